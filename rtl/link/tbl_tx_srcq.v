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

    // Staged rows for the row store, one of an even and one of an odd slot
    output wire [1:0] st_valid,
    output wire [1023:0] st_even_row,
    output wire [1023:0] st_odd_row,
    output wire [SLOT_W-1:0] st_even_slot,
    output wire [SLOT_W-1:0] st_odd_slot,
    input wire [1:0] st_take,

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

  // Stage up to four rows ahead of the row store, each in the entry of its slot
  // modulo four. The row store may take the two oldest rows not yet stored,
  // which lie in consecutive slots and so in consecutive banks, either or both
  // in a cycle. A take only marks its entry as stored. Rows leave the stage in
  // slot order a cycle later, once they and every row ahead of them are
  // stored, so the takes stay off every count and pointer of the queue.
  reg [1023:0] st_row_q[0:3];
  reg [3:0] st_eom_q;
  reg [3:0] st_stored_q;
  reg [PTR_W-1:0] st_next_slot_q;
  reg [2:0] st_count_q;

  wire [DESC_W-1:0] desc_new = {wr_nslots, cur_rows, cur_charge, cur_slots};
  wire [1:0] wr_entry = wr_slot_q[1:0];

  always @(posedge clk) begin
    if (wr_fire) begin
      st_row_q[wr_entry] <= wr_row;
      st_eom_q[wr_entry] <= wr_eom;
    end
  end

  // Retire the stored rows at the head of the stage
  wire [1:0] head_entry = st_slot_q[1:0];
  wire [1:0] second_entry = head_entry + 2'd1;
  wire head_stored = (st_count_q != 3'd0) & st_stored_q[head_entry];
  wire second_stored = (st_count_q > 3'd1) & st_stored_q[second_entry];
  wire retire_two = head_stored & second_stored;
  wire retire_one = head_stored & ~second_stored;
  wire [2:0] st_retire = {1'b0, retire_two, retire_one};

  // Offer the first row past them and the one behind it, each unless stored
  wire [PTR_W-1:0] st_slot_2 = ptr_add(st_slot_q, 2'd2);
  wire [PTR_W-1:0] st_slot_3 = ptr_add(st_slot_q, 2'd3);
  wire [1:0] first_entry = head_entry + {retire_two, retire_one};
  wire [1:0] behind_entry = first_entry + 2'd1;
  wire first_valid = st_count_q > st_retire;
  wire behind_valid = (st_count_q > st_retire + 3'd1) & ~st_stored_q[behind_entry];
  wire [PTR_W-1:0] first_slot = retire_two ? st_slot_2 : (retire_one ? st_next_slot_q : st_slot_q);
  wire [PTR_W-1:0] behind_slot = retire_two ? st_slot_3 : (retire_one ? st_slot_2 : st_next_slot_q);
  wire odd_first = first_entry[0];

  assign st_valid = odd_first ? {first_valid, behind_valid} : {behind_valid, first_valid};
  assign st_even_row = st_row_q[{first_entry[1]^first_entry[0], 1'b0}];
  assign st_odd_row = st_row_q[{first_entry[1], 1'b1}];
  assign st_even_slot = odd_first ? behind_slot : first_slot;
  assign st_odd_slot = odd_first ? first_slot : behind_slot;

  // Mark the taken rows as stored, and clear the marks of the retired ones
  wire [1:0] even_entry = {first_entry[1] ^ first_entry[0], 1'b0};
  wire [1:0] odd_entry = {first_entry[1], 1'b1};
  reg [3:0] st_stored_d;
  integer se;
  always @(*) begin
    for (se = 0; se < 4; se = se + 1) begin
      st_stored_d[se] = st_stored_q[se] & ~((retire_one | retire_two) && se[1:0] == head_entry) &
          ~(retire_two && se[1:0] == second_entry);
      if (se % 2 == 0)
        st_stored_d[se] = st_stored_d[se] | (st_take[0] & st_valid[0] & (even_entry == se[1:0]));
      else st_stored_d[se] = st_stored_d[se] | (st_take[1] & st_valid[1] & (odd_entry == se[1:0]));
    end
  end

  wire [2:0] st_count_d = st_count_q + {2'b00, wr_fire} - st_retire;
  wire st_room = st_count_d != 3'd4;
  wire [PTR_W-1:0] st_slot_d = first_slot;
  wire [PTR_W-1:0] st_next_slot_d = retire_two ? st_slot_3 : (retire_one ? st_slot_2 : st_next_slot_q);

  // Find the rows of the open message. They are the newest rows, so the staged
  // ones among them are the newest staged rows and the rest are in the bank.
  wire [PTR_W-1:0] open_first_slot = ptr_back(wr_slot_q, msg_rows_q);
  wire [1:0] open_staged = (st_count_q < {1'b0, msg_rows_q}) ? st_count_q[1:0] : msg_rows_q;
  wire [PTR_W-1:0] open_staged_slot = ptr_back(wr_slot_q, open_staged);

  // Clear the stored marks at a flush. A kept row is then written again to the
  // same slot, which also covers a row the row store takes in the flush cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st_stored_q <= 4'd0;
    else if (flush) st_stored_q <= 4'd0;
    else st_stored_q <= st_stored_d;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st_count_q <= 3'd0;
    else if (flush && keep_open) st_count_q <= {1'b0, open_staged};
    else if (flush) st_count_q <= 3'd0;
    else st_count_q <= st_count_d;
  end

  // Row slots and occupancy. A slot is taken when its row is accepted and freed
  // when the aligner fetches it. The fetch settles late in the cycle, so the
  // count takes the fetched rows a cycle later from a register, and a freed
  // slot reaches ready one cycle after its fetch.
  reg [1:0] rd_pop_q;
  wire [CNT_W-1:0] row_count_d = row_count_q + {{(CNT_W - 1) {1'b0}}, wr_fire} -
      {{(CNT_W - 2) {1'b0}}, rd_pop_q};
  wire row_room = row_count_d < DEPTH_CNT;

  // Step the fetch pointers by each possible pop count
  wire [3:0] pop_is;
  assign pop_is[0] = rd_pop == 2'd0;
  assign pop_is[1] = rd_pop == 2'd1;
  assign pop_is[2] = rd_pop == 2'd2;
  assign pop_is[3] = rd_pop == 2'd3;

  wire [PTR_W-1:0] rd_slot_3 = ptr_add(rd_slot_q, 2'd3);
  wire [PTR_W-1:0] rd_slot_4 = ptr_add(rd_next_slot_q, 2'd3);
  wire [PTR_W-1:0] rd_slot_5 = ptr_add(rd_next2_slot_q, 2'd3);
  wire [PTR_W-1:0] rd_slot_d = ({PTR_W{pop_is[0]}} & rd_slot_q) |
      ({PTR_W{pop_is[1]}} & rd_next_slot_q) | ({PTR_W{pop_is[2]}} & rd_next2_slot_q) |
      ({PTR_W{pop_is[3]}} & rd_slot_3);
  wire [PTR_W-1:0] rd_next_slot_d = ({PTR_W{pop_is[0]}} & rd_next_slot_q) |
      ({PTR_W{pop_is[1]}} & rd_next2_slot_q) | ({PTR_W{pop_is[2]}} & rd_slot_3) |
      ({PTR_W{pop_is[3]}} & rd_slot_4);
  wire [PTR_W-1:0] rd_next2_slot_d = ({PTR_W{pop_is[0]}} & rd_next2_slot_q) |
      ({PTR_W{pop_is[1]}} & rd_slot_3) | ({PTR_W{pop_is[2]}} & rd_slot_4) |
      ({PTR_W{pop_is[3]}} & rd_slot_5);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q <= {PTR_W{1'b0}};
      st_slot_q <= {PTR_W{1'b0}};
      st_next_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd1);
      rd_slot_q <= {PTR_W{1'b0}};
      rd_next_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd1);
      rd_next2_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd2);
      row_count_q <= {CNT_W{1'b0}};
      rd_pop_q <= 2'd0;
      ready_q <= 1'b0;
    end else if (flush && keep_open) begin
      st_slot_q <= open_staged_slot;
      st_next_slot_q <= ptr_add(open_staged_slot, 2'd1);
      rd_slot_q <= open_first_slot;
      rd_next_slot_q <= ptr_add(open_first_slot, 2'd1);
      rd_next2_slot_q <= ptr_add(open_first_slot, 2'd2);
      row_count_q <= {{(CNT_W - 2) {1'b0}}, msg_rows_q};
      rd_pop_q <= 2'd0;
      ready_q <= 1'b1;
    end else if (flush) begin
      wr_slot_q <= {PTR_W{1'b0}};
      st_slot_q <= {PTR_W{1'b0}};
      st_next_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd1);
      rd_slot_q <= {PTR_W{1'b0}};
      rd_next_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd1);
      rd_next2_slot_q <= ptr_add({PTR_W{1'b0}}, 2'd2);
      row_count_q <= {CNT_W{1'b0}};
      rd_pop_q <= 2'd0;
      ready_q <= 1'b1;
    end else begin
      wr_slot_q <= ptr_add(wr_slot_q, {1'b0, wr_fire});
      st_slot_q <= st_slot_d;
      st_next_slot_q <= st_next_slot_d;
      rd_slot_q <= rd_slot_d;
      rd_next_slot_q <= rd_next_slot_d;
      rd_next2_slot_q <= rd_next2_slot_d;
      row_count_q <= row_count_d;
      rd_pop_q <= rd_pop;
      ready_q <= row_room & st_room;
    end
  end

  // Count a descriptor once its last row and every row ahead of it are in the
  // row store. The descriptor is registered as its last row arrives and written
  // a cycle later, which is still no later than it can be counted, so the
  // header decode and the sums of the source's row stay off the memory write.
  wire desc_write = wr_fire & wr_eom;
  reg desc_write_q;
  reg [DESC_W-1:0] desc_new_q;

  always @(posedge clk) begin
    if (desc_write) desc_new_q <= desc_new;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) desc_write_q <= 1'b0;
    else desc_write_q <= desc_write;
  end

  wire [CNT_W-1:0] desc_count_in = desc_count_q - {{(CNT_W - 1) {1'b0}}, desc_pop};
  wire [CNT_W-1:0] desc_count_d = desc_count_in +
      {{(CNT_W - 1) {1'b0}}, (retire_one | retire_two) & st_eom_q[head_entry]} +
      {{(CNT_W - 1) {1'b0}}, retire_two & st_eom_q[second_entry]};

  always @(posedge clk) begin
    if (desc_write_q) desc_mem[desc_wr_ptr_q] <= desc_new_q;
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
      desc_wr_ptr_q <= ptr_add(desc_wr_ptr_q, {1'b0, desc_write_q});
      if (desc_pop) begin
        desc_rd_ptr_q <= desc_next_ptr_q;
        desc_next_ptr_q <= desc_next2_ptr_q;
        desc_next2_ptr_q <= ptr_add(desc_next2_ptr_q, 2'd1);
      end
      desc_count_q <= desc_count_d;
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

  assign desc_open = took_q | (st_count_q != 3'd0);

endmodule
