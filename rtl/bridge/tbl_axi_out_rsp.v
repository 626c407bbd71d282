// Outbound bridge response consumer

module tbl_axi_out_rsp (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    // Only the response VCs 4..7 are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [7:0] rb_vc_avail,
    output wire cn_req_valid,
    output wire [2:0] cn_req_vc,
    input wire cn_req_ready,
    input wire rb_rsp_valid,
    input wire [2:0] rb_rsp_vc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1023:0] rb_rsp_row,
    input wire [2:0] rb_rsp_first,
    input wire [3:0] rb_rsp_count,
    output wire cn_free_valid,
    output wire [2:0] cn_free_vc,
    output wire cn_free_pool,
    output wire [4:0] cn_free_cnt,
    output wire [1:0] sg_wr_valid,
    output wire [3:0] sg_wr_port,
    output wire [15:0] sg_wr_tag,
    output wire [7:0] sg_wr_mask,
    output wire [4095:0] sg_wr_data,
    output wire [1:0] sg_rd_done,
    output wire [1:0] sg_wr_done,
    output wire [3:0] sg_done_port,
    output wire [19:0] sg_done_tag,
    output wire [3:0] sg_done_resp
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PRE_W = 4 + 8 * (5 + 4);
  localparam integer ROW_W = PRE_W + 2 + 3 + 1024;
  localparam integer DEPTH = 4;

  // Request rows while the row queue has room for every answer in flight
  reg req_lock_q;
  reg [1:0] req_pick_q;
  reg [1:0] req_last_q;
  reg [1:0] req_flight_q;
  reg [1:0] req_drop_q;

  wire [2:0] fifo_count;
  wire fifo_empty;
  // The row queue never fills, because requests reserve room for their answers
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_W-1:0] fifo_head;
  reg hd_valid_q;
  reg [ROW_W-1:0] hd_q;

  wire [3:0] avail = rb_vc_avail[7:4];
  reg [1:0] free_pick;
  reg [1:0] rr_idx;
  integer r;
  always @(*) begin
    free_pick = req_last_q;
    rr_idx = 2'd0;
    for (r = 3; r >= 0; r = r - 1) begin
      rr_idx = req_last_q + 2'd1 + r[1:0];
      if (avail[rr_idx]) free_pick = rr_idx;
    end
  end
  wire [1:0] req_pick = req_lock_q ? req_pick_q : free_pick;
  wire [3:0] reserved = {1'b0, fifo_count} + {3'd0, hd_valid_q} + {3'd0, req_flight_q[0]} +
      {3'd0, req_flight_q[1]};
  wire room = (reserved < DEPTH[3:0]);
  assign cn_req_valid = !lc_flush && room && (req_lock_q || (|avail));
  assign cn_req_vc = {1'b1, req_pick};
  wire req_take = cn_req_valid && cn_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_lock_q   <= 1'b0;
      req_pick_q   <= 2'd0;
      req_last_q   <= 2'd3;
      req_flight_q <= 2'd0;
      req_drop_q   <= 2'd0;
    end else if (lc_flush) begin
      req_lock_q   <= 1'b0;
      req_flight_q <= 2'd0;
      req_drop_q   <= 2'd3;
    end else begin
      req_flight_q <= {req_flight_q[0], req_take};
      req_drop_q   <= {req_drop_q[0], 1'b0};
      if (req_take) begin
        req_lock_q <= 1'b0;
        req_last_q <= req_pick;
      end else if (cn_req_valid) begin
        req_lock_q <= 1'b1;
        req_pick_q <= req_pick;
      end
    end
  end

  // Queue the answered rows; answers to requests made before a flush are dropped. The row being
  // parsed sits in its own register, so the parser does not wait behind the queue's read mux.
  wire row_push = rb_rsp_valid && !lc_flush && !req_drop_q[1];
  // Work out, as the row arrives, how far a message starting at each slot reaches in it, so the
  // parser only selects
  wire [3:0] in_end_of_row = {1'b0, rb_rsp_first} + rb_rsp_count;
  reg [PRE_W-1:0] in_pre;
  reg [4:0] in_len;
  reg [3:0] in_room;
  reg [4:0] in_take;
  integer m;
  always @(*) begin
    in_pre = {PRE_W{1'b0}};
    in_len = 5'd0;
    in_room = 4'd0;
    in_take = 5'd0;
    in_pre[PRE_W-1-:4] = in_end_of_row;
    for (m = 0; m < 8; m = m + 1) begin
      in_len = rb_rsp_row[128*m+TBL_H_LEN_LSB+:TBL_MSG_LEN_W];
      in_room = in_end_of_row - m[3:0] - 4'd1;
      in_take = (in_len < {1'b0, in_room}) ? in_len : {1'b0, in_room};
      in_pre[9*m+:9] = {m[3:0] + 4'd1 + in_take[3:0], in_take};
    end
  end
  wire [ROW_W-1:0] row_in = {in_pre, rb_rsp_vc[1:0], rb_rsp_first, rb_rsp_row};
  wire row_pop;
  wire hd_load = !hd_valid_q || row_pop;
  wire bypass = hd_load && fifo_empty;

  tbl_axi_out_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(DEPTH - 1),
      .AW   (2)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (lc_flush),
      .push     (row_push && !bypass),
      .push_data(row_in),
      .pop      (hd_load && !fifo_empty),
      .head     (fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_valid_q <= 1'b0;
    end else if (lc_flush) begin
      hd_valid_q <= 1'b0;
    end else if (hd_load) begin
      hd_valid_q <= !fifo_empty || row_push;
    end
  end

  always @(posedge clk) begin
    if (hd_load) hd_q <= fifo_empty ? row_in : fifo_head;
  end

  wire [PRE_W-1:0] hd_pre = hd_q[ROW_W-1-:PRE_W];
  wire [1:0] hd_vc = hd_q[ROW_W-PRE_W-1-:2];
  wire [2:0] hd_first = hd_q[ROW_W-PRE_W-3-:3];
  wire [1023:0] hd_row = hd_q[1023:0];

  // Per-VC message state
  reg [4:0] cx_rem_q[0:3];
  reg cx_rd_q[0:3];
  reg cx_wr_q[0:3];
  reg [1:0] cx_port_q[0:3];
  reg [9:0] cx_tag_q[0:3];
  reg [1:0] cx_resp_q[0:3];
  reg cx_pool_q[0:3];
  reg [4:0] cx_total_q[0:3];
  reg [3:0] cx_slot_q[0:3];
  reg [511:0] cx_part_q[0:3];

  reg ps_mid_q;
  reg [3:0] ps_pos_q;

  wire [3:0] row_end = hd_pre[PRE_W-1-:4];
  wire [3:0] pos = ps_mid_q ? ps_pos_q : {1'b0, hd_first};

  // Read every slot as if it were a header, so the second message of a row needs only a mux
  reg [1:0] kh_op[0:7];
  reg [4:0] kh_len[0:7];
  reg [1:0] kh_port[0:7];
  reg [9:0] kh_tag[0:7];
  reg [1:0] kh_resp[0:7];
  reg kh_pool[0:7];
  reg [3:0] kh_slot[0:7];
  reg [4:0] kh_take[0:7];
  reg [3:0] kh_end[0:7];
  integer k;
  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      kh_op[k]   = hd_row[128*k+TBL_H_OP_LSB+:TBL_H_OP_W];
      kh_len[k]  = hd_row[128*k+TBL_H_LEN_LSB+:TBL_MSG_LEN_W];
      kh_port[k] = hd_row[128*k+TBL_H_PORT_LSB+:2];
      kh_tag[k]  = hd_row[128*k+TBL_H_TAG_LSB+:TBL_H_TAG_W];
      kh_resp[k] = hd_row[128*k+TBL_H_RESP_LSB+:2];
      kh_pool[k] = hd_row[128*k+TBL_H_POOL];
      kh_slot[k] = hd_row[128*k+TBL_H_ADDR_LSB+4+:4];
      kh_take[k] = hd_pre[9*k+:5];
      kh_end[k]  = hd_pre[9*k+5+:4];
    end
  end

  // First segment: the open message of the VC, or a new one at the current slot
  wire [2:0] pa = pos[2:0];
  wire a_hdr = (cx_rem_q[hd_vc] == 5'd0);
  wire a_rd = a_hdr ? (kh_op[pa] == TBL_OP_RD_RSP) : cx_rd_q[hd_vc];
  wire a_wr = a_hdr ? (kh_op[pa] == TBL_OP_WR_RSP) : cx_wr_q[hd_vc];
  wire [1:0] a_port = a_hdr ? kh_port[pa] : cx_port_q[hd_vc];
  wire [9:0] a_tag = a_hdr ? kh_tag[pa] : cx_tag_q[hd_vc];
  wire [1:0] a_resp = a_hdr ? kh_resp[pa] : cx_resp_q[hd_vc];
  wire a_pool = a_hdr ? kh_pool[pa] : cx_pool_q[hd_vc];
  wire [4:0] a_total = a_hdr ? (kh_len[pa] + 5'd1) : cx_total_q[hd_vc];
  wire [3:0] a_slot = a_hdr ? kh_slot[pa] : cx_slot_q[hd_vc];
  wire [2:0] a_start = a_hdr ? (pos[2:0] + 3'd1) : pos[2:0];
  wire [4:0] a_left = a_hdr ? kh_len[pa] : cx_rem_q[hd_vc];
  wire [3:0] a_room = row_end - pos;
  wire [4:0] a_take = a_hdr ? kh_take[pa] : ((a_left < {1'b0, a_room}) ? a_left : {1'b0, a_room});
  wire [3:0] a_end = a_hdr ? kh_end[pa] : (pos + a_take[3:0]);
  wire a_msg_end = (a_take == a_left);
  wire [4:0] a_slot_end = {1'b0, a_slot} + a_take;

  // Second segment: a message whose header follows the first one in the same row
  wire [2:0] pb = a_end[2:0];
  wire b_here = a_msg_end && (a_end != row_end);
  wire b_rd = (kh_op[pb] == TBL_OP_RD_RSP);
  wire b_wr = (kh_op[pb] == TBL_OP_WR_RSP);
  wire [1:0] b_port = kh_port[pb];
  wire [9:0] b_tag = kh_tag[pb];
  wire [1:0] b_resp = kh_resp[pb];
  wire b_pool = kh_pool[pb];
  wire [4:0] b_total = kh_len[pb] + 5'd1;
  wire [3:0] b_slot = kh_slot[pb];
  wire [2:0] b_start = a_end[2:0] + 3'd1;
  wire [4:0] b_take = kh_take[pb];
  wire [3:0] b_end = kh_end[pb];
  wire b_msg_end = (b_take == kh_len[pb]);
  wire [4:0] b_slot_end = {1'b0, b_slot} + b_take;

  // Place each segment's data at its block slots; the first completes the VC's open RAM row
  reg [2047:0] a_blk;
  reg [2047:0] b_blk;
  reg [2:0] a_src;
  reg [2:0] b_src;
  integer i;
  always @(*) begin
    a_blk = {2048{1'b0}};
    b_blk = {2048{1'b0}};
    a_src = 3'd0;
    b_src = 3'd0;
    for (i = 0; i < 16; i = i + 1) begin
      a_src = i[2:0] - a_slot[2:0] + a_start;
      b_src = i[2:0] - b_slot[2:0] + b_start;
      if ((i[3:2] == a_slot[3:2]) && (i[1:0] < a_slot[1:0])) begin
        a_blk[128*i+:128] = cx_part_q[hd_vc][128*i[1:0]+:128];
      end else begin
        a_blk[128*i+:128] = hd_row[128*a_src+:128];
      end
      b_blk[128*i+:128] = hd_row[128*b_src+:128];
    end
  end

  // Write the RAM rows that are complete, or the last one at the end of the message
  reg [3:0] a_mask;
  reg [3:0] b_mask;
  integer q;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      a_mask[q] = a_rd && (a_take != 5'd0) && (q[1:0] >= a_slot[3:2]) &&
          ((q[2:0] < a_slot_end[4:2]) ||
           (a_msg_end && (q[2:0] == a_slot_end[4:2]) && (a_slot_end[1:0] != 2'd0)));
      b_mask[q] = b_rd && (b_take != 5'd0) && (q[1:0] >= b_slot[3:2]) &&
          ((q[2:0] < b_slot_end[4:2]) ||
           (b_msg_end && (q[2:0] == b_slot_end[4:2]) && (b_slot_end[1:0] != 2'd0)));
    end
  end

  // Take the second segment unless it writes a bank of the same port as the first
  reg [3:0] fq_count_q;
  wire fq_room2 = (fq_count_q <= 4'd6);
  wire step_go = hd_valid_q && !lc_flush && fq_room2;
  wire b_clash = (a_port == b_port) && ((a_mask & b_mask) != 4'd0);
  wire b_go = b_here && !b_clash;
  wire [3:0] step_end = b_go ? b_end : a_end;
  wire row_done = (step_end == row_end);
  assign row_pop = step_go && row_done;

  integer v;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_mid_q <= 1'b0;
      ps_pos_q <= 4'd0;
      for (v = 0; v < 4; v = v + 1) begin
        cx_rem_q[v]   <= 5'd0;
        cx_rd_q[v]    <= 1'b0;
        cx_wr_q[v]    <= 1'b0;
        cx_port_q[v]  <= 2'd0;
        cx_tag_q[v]   <= 10'd0;
        cx_resp_q[v]  <= 2'd0;
        cx_pool_q[v]  <= 1'b0;
        cx_total_q[v] <= 5'd0;
        cx_slot_q[v]  <= 4'd0;
      end
    end else if (lc_flush) begin
      ps_mid_q <= 1'b0;
      for (v = 0; v < 4; v = v + 1) cx_rem_q[v] <= 5'd0;
    end else if (step_go) begin
      ps_mid_q <= !row_done;
      ps_pos_q <= step_end;
      if (b_go) begin
        cx_rem_q[hd_vc]   <= kh_len[pb] - b_take;
        cx_slot_q[hd_vc]  <= b_slot_end[3:0];
        cx_rd_q[hd_vc]    <= b_rd;
        cx_wr_q[hd_vc]    <= b_wr;
        cx_port_q[hd_vc]  <= b_port;
        cx_tag_q[hd_vc]   <= b_tag;
        cx_resp_q[hd_vc]  <= b_resp;
        cx_pool_q[hd_vc]  <= b_pool;
        cx_total_q[hd_vc] <= b_total;
      end else begin
        cx_rem_q[hd_vc]   <= a_left - a_take;
        cx_slot_q[hd_vc]  <= a_slot_end[3:0];
        cx_rd_q[hd_vc]    <= a_rd;
        cx_wr_q[hd_vc]    <= a_wr;
        cx_port_q[hd_vc]  <= a_port;
        cx_tag_q[hd_vc]   <= a_tag;
        cx_resp_q[hd_vc]  <= a_resp;
        cx_pool_q[hd_vc]  <= a_pool;
        cx_total_q[hd_vc] <= a_total;
      end
    end
  end

  // Keep the open RAM row of each VC
  always @(posedge clk) begin
    if (step_go && b_go && b_take != 5'd0) cx_part_q[hd_vc] <= b_blk[512*b_slot_end[3:2]+:512];
    else if (step_go && !b_go && a_take != 5'd0)
      cx_part_q[hd_vc] <= a_blk[512*a_slot_end[3:2]+:512];
  end

  // Register the writes and completions of both segments
  reg [1:0] wr_valid_q;
  reg [3:0] wr_port_q;
  reg [15:0] wr_tag_q;
  reg [7:0] wr_mask_q;
  reg [4095:0] wr_data_q;
  reg [1:0] rd_done_q;
  reg [1:0] wr_done_q;
  reg [3:0] done_port_q;
  reg [19:0] done_tag_q;
  reg [3:0] done_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 2'b00;
      wr_port_q <= 4'd0;
      wr_tag_q <= 16'd0;
      wr_mask_q <= 8'd0;
      rd_done_q <= 2'b00;
      wr_done_q <= 2'b00;
      done_port_q <= 4'd0;
      done_tag_q <= 20'd0;
      done_resp_q <= 4'd0;
    end else begin
      wr_valid_q <= {step_go && b_go && (|b_mask), step_go && (|a_mask)};
      rd_done_q  <= {step_go && b_go && b_msg_end && b_rd, step_go && a_msg_end && a_rd};
      wr_done_q  <= {step_go && b_go && b_msg_end && b_wr, step_go && a_msg_end && a_wr};
      if (step_go) begin
        wr_port_q <= {b_port, a_port};
        wr_tag_q <= {b_tag[7:0], a_tag[7:0]};
        wr_mask_q <= {b_mask, a_mask};
        done_port_q <= {b_port, a_port};
        done_tag_q <= {b_tag, a_tag};
        done_resp_q <= {b_resp, a_resp};
      end
    end
  end

  always @(posedge clk) begin
    if (step_go) wr_data_q <= {b_blk, a_blk};
  end

  assign sg_wr_valid = wr_valid_q;
  assign sg_wr_port = wr_port_q;
  assign sg_wr_tag = wr_tag_q;
  assign sg_wr_mask = wr_mask_q;
  assign sg_wr_data = wr_data_q;
  assign sg_rd_done = rd_done_q;
  assign sg_wr_done = wr_done_q;
  assign sg_done_port = done_port_q;
  assign sg_done_tag = done_tag_q;
  assign sg_done_resp = done_resp_q;

  // Queue the frees; two may arrive in a cycle and one leaves
  localparam integer FQ_W = 2 + 1 + 5;
  reg [8*FQ_W-1:0] fq_q;
  wire fq_push_a = step_go && a_msg_end;
  wire fq_push_b = step_go && b_go && b_msg_end;
  wire [FQ_W-1:0] fq_a = {hd_vc, a_pool, a_total};
  wire [FQ_W-1:0] fq_b = {hd_vc, b_pool, b_total};
  wire fq_pop = (fq_count_q != 4'd0);
  wire [3:0] fq_base = fq_count_q - {3'd0, fq_pop};
  reg [8*FQ_W-1:0] fq_next;
  integer e;
  always @(*) begin
    fq_next = fq_pop ? {{FQ_W{1'b0}}, fq_q[8*FQ_W-1:FQ_W]} : fq_q;
    for (e = 0; e < 8; e = e + 1) begin
      if (fq_push_a && fq_base == e[3:0]) fq_next[FQ_W*e+:FQ_W] = fq_a;
      if (fq_push_b && fq_base + {3'd0, fq_push_a} == e[3:0]) fq_next[FQ_W*e+:FQ_W] = fq_b;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_q <= {8 * FQ_W{1'b0}};
      fq_count_q <= 4'd0;
    end else if (lc_flush) begin
      fq_count_q <= 4'd0;
    end else begin
      fq_q <= fq_next;
      fq_count_q <= fq_base + {3'd0, fq_push_a} + {3'd0, fq_push_b};
    end
  end

  // Frees stop with the flush that empties the receive buffer
  assign cn_free_valid = fq_pop && !lc_flush;
  assign cn_free_vc = {1'b1, fq_q[FQ_W-1-:2]};
  assign cn_free_pool = fq_q[5];
  assign cn_free_cnt = fq_q[4:0];

endmodule
