// Transmit source queue

module tbl_tx_srcq #(
    parameter integer DEPTH = 12,
    parameter integer SLOT_W = 4,
    parameter integer KEEP_OPEN_MSG = 0
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Rows from the source
    input wire wr_valid,
    output wire wr_ready,
    input wire [1023:0] wr_row,
    input wire [3:0] wr_nslots,
    input wire [7:0] wr_hdr,
    input wire wr_eom,

    // Staged row for the row store
    output wire st_valid,
    output wire [1023:0] st_row,
    output wire [SLOT_W-1:0] st_slot,
    input wire st_take,

    // Row reads by the aligner
    input wire [1:0] rd_pop,
    output wire [SLOT_W-1:0] rd_head_slot,
    output wire [15:0] rd_head_kinds,
    output wire [SLOT_W-1:0] rd_next_slot,
    output wire [15:0] rd_next_kinds,
    output wire [SLOT_W-1:0] rd_next2_slot,
    output wire [15:0] rd_next2_kinds,

    // Message descriptors for the arbiter
    input wire desc_pop,
    output wire desc_head_valid,
    output wire [4:0] desc_head_slots,
    output wire [4:0] desc_head_charge,
    output wire [1:0] desc_head_rows,
    output wire [3:0] desc_head_last,
    output wire desc_next_valid,
    output wire [4:0] desc_next_slots,
    output wire [4:0] desc_next_charge,
    output wire [1:0] desc_next_rows,
    output wire [3:0] desc_next_last,
    output wire desc_next2_valid,
    output wire [4:0] desc_next2_slots,
    output wire desc_open
);

  // The shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SLOT_W must be $clog2(DEPTH)
  localparam integer PTR_W = SLOT_W;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer DESC_W = 16;
  localparam [PTR_W+1:0] DEPTH_PTR = DEPTH[PTR_W+1:0];
  localparam [CNT_W-1:0] DEPTH_CNT = DEPTH[CNT_W-1:0];

  reg [15:0] kinds_mem[0:DEPTH-1];
  reg [DESC_W-1:0] desc_mem[0:DEPTH-1];

  reg [PTR_W-1:0] wr_slot_q;
  reg [PTR_W-1:0] st_slot_q;
  reg [PTR_W-1:0] rd_slot_q;
  reg [PTR_W-1:0] rd_next_slot_q;
  reg [PTR_W-1:0] rd_next2_slot_q;
  reg [CNT_W-1:0] row_count_q;
  reg ready_q;

  reg [PTR_W-1:0] desc_wr_ptr_q;
  reg [PTR_W-1:0] desc_rd_ptr_q;
  reg [PTR_W-1:0] desc_next_ptr_q;
  reg [PTR_W-1:0] desc_next2_ptr_q;
  reg [CNT_W-1:0] desc_count_q;

  reg in_msg_q;
  reg [1:0] msg_rows_q;
  reg [4:0] msg_slots_q;
  reg msg_rd_req_q;
  reg [4:0] msg_rlen_q;
  reg [1:0] msg_nstrb_q;

  wire wr_fire = wr_valid & ready_q & ~flush;

  // A message still open at a flush can be kept for the new session. Its
  // source then sees ready low in the flush cycle, so no row is lost there.
  wire keep_open = (KEEP_OPEN_MSG != 0) & in_msg_q;
  wire flush_stall = (KEEP_OPEN_MSG != 0) & flush;

  // Wrap pointers at a queue depth that need not be a power of two
  function automatic [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] ptr;
    input [1:0] inc;
    reg [PTR_W+1:0] sum;
    begin
      sum = {2'b00, ptr} + {{PTR_W{1'b0}}, inc};
      if (sum >= DEPTH_PTR) sum = sum - DEPTH_PTR;
      ptr_add = sum[PTR_W-1:0];
    end
  endfunction

  function automatic [PTR_W-1:0] ptr_back;
    input [PTR_W-1:0] ptr;
    input [1:0] dec;
    reg [PTR_W+1:0] diff;
    begin
      diff = {2'b00, ptr} + DEPTH_PTR - {{PTR_W{1'b0}}, dec};
      if (diff >= DEPTH_PTR) diff = diff - DEPTH_PTR;
      ptr_back = diff[PTR_W-1:0];
    end
  endfunction

  // Decode the header of a first row
  wire [1:0] hdr_op = wr_row[TBL_H_OP_LSB+:TBL_H_OP_W];
  wire [4:0] hdr_len = wr_row[TBL_H_LEN_LSB+:TBL_MSG_LEN_W];
  wire hdr_partial = wr_row[TBL_H_PARTIAL];
  wire [4:0] hdr_rlen = wr_row[TBL_H_RLEN_LSB+:TBL_MSG_LEN_W];
  wire [1:0] hdr_nstrb = hdr_partial ? ((hdr_len > 5'd8) ? 2'd2 : 2'd1) : 2'd0;

  wire first_row = ~in_msg_q;
  wire [1:0] cur_nstrb = first_row ? hdr_nstrb : msg_nstrb_q;
  wire cur_rd_req = first_row ? (hdr_op == TBL_OP_RD_REQ) : msg_rd_req_q;
  wire [4:0] cur_rlen = first_row ? hdr_rlen : msg_rlen_q;
  wire [1:0] cur_rows = first_row ? 2'd1 : msg_rows_q + 2'd1;
  wire [4:0] cur_slots = (first_row ? 5'd0 : msg_slots_q) + {1'b0, wr_nslots};
  wire [4:0] cur_charge = cur_rd_req ? cur_rlen + 5'd1 : cur_slots;

  // Mark slot kinds of the incoming row. The source marks every slot that holds a
  // header, and slot 0 of a first row is a header whether marked or not, so a
  // source of one message per entry can tie its marks low.
  reg [15:0] wr_kinds;
  integer k;
  always @(*) begin
    for (k = 0; k < TBL_BEAT_SLOTS; k = k + 1) begin
      if (k >= wr_nslots) wr_kinds[2*k+:2] = TBL_SK_EMPTY;
      else if (wr_hdr[k] || (first_row && k == 0)) wr_kinds[2*k+:2] = TBL_SK_HDR;
      else if (first_row && k <= cur_nstrb) wr_kinds[2*k+:2] = TBL_SK_STRB;
      else wr_kinds[2*k+:2] = TBL_SK_DATA;
    end
  end

  // Register the kinds of an accepted row
  reg kd_valid_q;
  reg [PTR_W-1:0] kd_slot_q;
  reg [15:0] kd_kinds_q;

  always @(posedge clk) begin
    if (wr_fire) begin
      kd_slot_q  <= wr_slot_q;
      kd_kinds_q <= wr_kinds;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kd_valid_q <= 1'b0;
    else kd_valid_q <= wr_fire;
  end

  // Keep the kinds beside the row pointers, since the aligner needs them a stage
  // ahead of the row data. They are written a cycle after the row, which is no
  // later than its message can be counted.
  integer ke;
  always @(posedge clk) begin
    for (ke = 0; ke < DEPTH; ke = ke + 1)
    if (kd_valid_q && kd_slot_q == ke[PTR_W-1:0]) kinds_mem[ke] <= kd_kinds_q;
  end

  // Track the message being written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_msg_q <= 1'b0;
      msg_rows_q <= 2'd0;
      msg_slots_q <= 5'd0;
      msg_rd_req_q <= 1'b0;
      msg_rlen_q <= 5'd0;
      msg_nstrb_q <= 2'd0;
    end else if (flush) begin
      in_msg_q <= keep_open;
    end else if (wr_fire) begin
      in_msg_q <= ~wr_eom;
      msg_rows_q <= cur_rows;
      msg_slots_q <= cur_slots;
      msg_rd_req_q <= cur_rd_req;
      msg_rlen_q <= cur_rlen;
      msg_nstrb_q <= cur_nstrb;
    end
  end

  // Stage two rows ahead of the row store. A staged row waits for a bank that no
  // fetch may read in that cycle; two entries keep one row a cycle flowing.
  reg [1023:0] st_row_q[0:1];
  reg [1:0] st_eom_q;
  reg st_wr_q;
  reg st_rd_q;
  reg [1:0] st_count_q;

  wire [DESC_W-1:0] desc_new = {wr_nslots, cur_rows, cur_charge, cur_slots};

  always @(posedge clk) begin
    if (wr_fire) begin
      st_row_q[st_wr_q] <= wr_row;
      st_eom_q[st_wr_q] <= wr_eom;
    end
  end

  wire st_fire = st_take & (st_count_q != 2'd0) & ~flush;
  wire [1:0] st_count_d = st_count_q + {1'b0, wr_fire} - {1'b0, st_fire};

  // Find the rows of the open message. They are the newest rows, so the staged
  // ones among them are the newest staged rows and the rest are in the bank.
  wire [PTR_W-1:0] open_first_slot = ptr_back(wr_slot_q, msg_rows_q);
  wire [1:0] open_staged = (st_count_q < msg_rows_q) ? st_count_q : msg_rows_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_wr_q <= 1'b0;
      st_rd_q <= 1'b0;
      st_count_q <= 2'd0;
    end else if (flush && keep_open) begin
      // A kept row that the row store takes in the flush cycle stays staged
      // and is written again later, to the same slot
      st_rd_q <= st_wr_q ^ open_staged[0];
      st_count_q <= open_staged;
    end else if (flush) begin
      st_wr_q <= 1'b0;
      st_rd_q <= 1'b0;
      st_count_q <= 2'd0;
    end else begin
      if (wr_fire) st_wr_q <= ~st_wr_q;
      if (st_fire) st_rd_q <= ~st_rd_q;
      st_count_q <= st_count_d;
    end
  end

  assign st_valid = st_count_q != 2'd0;
  assign st_row   = st_row_q[st_rd_q];
  assign st_slot  = st_slot_q;

  // Row slots and occupancy. A slot is taken when its row is accepted and freed when
  // the aligner fetches it.
  wire [CNT_W-1:0] row_count_d = row_count_q + {{(CNT_W - 1) {1'b0}}, wr_fire} -
      {{(CNT_W - 2) {1'b0}}, rd_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q <= {PTR_W{1'b0}};
      st_slot_q <= {PTR_W{1'b0}};
      rd_slot_q <= {PTR_W{1'b0}};
      rd_next_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd1);
      rd_next2_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd2);
      row_count_q <= {CNT_W{1'b0}};
      ready_q <= 1'b0;
    end else if (flush && keep_open) begin
      st_slot_q <= ptr_back(wr_slot_q, open_staged);
      rd_slot_q <= open_first_slot;
      rd_next_slot_q <= ptr_add(open_first_slot, 2'd1);
      rd_next2_slot_q <= ptr_add(open_first_slot, 2'd2);
      row_count_q <= {{(CNT_W - 2) {1'b0}}, msg_rows_q};
      ready_q <= open_staged != 2'd2;
    end else if (flush) begin
      wr_slot_q <= {PTR_W{1'b0}};
      st_slot_q <= {PTR_W{1'b0}};
      rd_slot_q <= {PTR_W{1'b0}};
      rd_next_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd1);
      rd_next2_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd2);
      row_count_q <= {CNT_W{1'b0}};
      ready_q <= 1'b1;
    end else begin
      wr_slot_q <= ptr_add(wr_slot_q, {1'b0, wr_fire});
      st_slot_q <= ptr_add(st_slot_q, {1'b0, st_fire});
      rd_slot_q <= ptr_add(rd_slot_q, rd_pop);
      rd_next_slot_q <= ptr_add(rd_next_slot_q, rd_pop);
      rd_next2_slot_q <= ptr_add(rd_next2_slot_q, rd_pop);
      row_count_q <= row_count_d;
      ready_q <= (row_count_d < DEPTH_CNT) && (st_count_d != 2'd2);
    end
  end

  // Write a descriptor as the last row of its message arrives, and count it
  // once that row is in the row store. The write then stays off the path
  // from the row store's bank choice.
  wire desc_write = wr_fire & wr_eom;
  wire desc_push = st_fire & st_eom_q[st_rd_q];

  always @(posedge clk) begin
    if (desc_write) desc_mem[desc_wr_ptr_q] <= desc_new;
  end

  // Keep three read pointers, so the three oldest descriptors are read from registers
  localparam [PTR_W-1:0] SECOND_PTR = 1;
  localparam [PTR_W-1:0] THIRD_PTR = 2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_ptr_q <= {PTR_W{1'b0}};
      desc_rd_ptr_q <= {PTR_W{1'b0}};
      desc_next_ptr_q <= SECOND_PTR;
      desc_next2_ptr_q <= THIRD_PTR;
      desc_count_q <= {CNT_W{1'b0}};
    end else if (flush) begin
      desc_wr_ptr_q <= {PTR_W{1'b0}};
      desc_rd_ptr_q <= {PTR_W{1'b0}};
      desc_next_ptr_q <= SECOND_PTR;
      desc_next2_ptr_q <= THIRD_PTR;
      desc_count_q <= {CNT_W{1'b0}};
    end else begin
      desc_wr_ptr_q <= ptr_add(desc_wr_ptr_q, {1'b0, desc_write});
      if (desc_pop) begin
        desc_rd_ptr_q <= desc_next_ptr_q;
        desc_next_ptr_q <= desc_next2_ptr_q;
        desc_next2_ptr_q <= ptr_add(desc_next2_ptr_q, 2'd1);
      end
      desc_count_q <= desc_count_q + {{(CNT_W - 1) {1'b0}}, desc_push} -
          {{(CNT_W - 1) {1'b0}}, desc_pop};
    end
  end

  // Present the kinds of the three oldest rows and the three oldest descriptors
  reg [15:0] head_kinds, next_kinds, next2_kinds;
  reg [DESC_W-1:0] desc_head;
  reg [DESC_W-1:0] desc_next;
  reg [4:0] desc_next2;
  integer re;
  always @(*) begin
    head_kinds  = 16'd0;
    next_kinds  = 16'd0;
    next2_kinds = 16'd0;
    desc_head   = {DESC_W{1'b0}};
    desc_next   = {DESC_W{1'b0}};
    desc_next2  = 5'd0;
    for (re = 0; re < DEPTH; re = re + 1) begin
      if (rd_slot_q == re[PTR_W-1:0]) head_kinds = kinds_mem[re];
      if (rd_next_slot_q == re[PTR_W-1:0]) next_kinds = kinds_mem[re];
      if (rd_next2_slot_q == re[PTR_W-1:0]) next2_kinds = kinds_mem[re];
      if (desc_rd_ptr_q == re[PTR_W-1:0]) desc_head = desc_mem[re];
      if (desc_next_ptr_q == re[PTR_W-1:0]) desc_next = desc_mem[re];
      if (desc_next2_ptr_q == re[PTR_W-1:0]) desc_next2 = desc_mem[re][4:0];
    end
  end

  assign wr_ready = ready_q & ~flush_stall;
  assign rd_head_slot = rd_slot_q;
  assign rd_head_kinds = head_kinds;
  assign rd_next_slot = rd_next_slot_q;
  assign rd_next_kinds = next_kinds;
  assign rd_next2_slot = rd_next2_slot_q;
  assign rd_next2_kinds = next2_kinds;

  assign desc_head_valid = desc_count_q != {CNT_W{1'b0}};
  assign desc_head_slots = desc_head[4:0];
  assign desc_head_charge = desc_head[9:5];
  assign desc_head_rows = desc_head[11:10];
  assign desc_head_last = desc_head[15:12];
  assign desc_next_valid = desc_count_q > 1;
  assign desc_next_slots = desc_next[4:0];
  assign desc_next_charge = desc_next[9:5];
  assign desc_next_rows = desc_next[11:10];
  assign desc_next_last = desc_next[15:12];
  assign desc_next2_valid = desc_count_q > 2;
  assign desc_next2_slots = desc_next2;

  // Flag a message on its way in, a row taken in the last cycle or one staged.
  // A source that stops in mid-message drops the flag a cycle later.
  reg took_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) took_q <= 1'b0;
    else took_q <= wr_fire;
  end

  assign desc_open = took_q | (st_count_q != 2'd0);

endmodule
