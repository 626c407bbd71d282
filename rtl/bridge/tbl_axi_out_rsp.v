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
    output wire [15:0] sg_bank_valid,
    output wire [127:0] sg_bank_tag,
    output wire [8191:0] sg_bank_data,
    output wire [7:0] sg_cpl_rd,
    output wire [7:0] sg_cpl_wr,
    output wire [15:0] sg_cpl_port,
    output wire [79:0] sg_cpl_tag,
    output wire [15:0] sg_cpl_resp
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 5;
  localparam integer OPEN_W = 1 + 5 + 4 + 1 + 1 + 2 + 10 + 2 + 1 + 5;
  localparam integer SLOT_PRE_W = 8 + 1 + 4 + 1 + 1 + 3 + OPEN_W;
  localparam integer PRE_W = 8 * SLOT_PRE_W;
  localparam integer ROW_W = PRE_W + 2 + 3 + 4 + 1024;
  localparam integer ACC_W = 9;

  // Request rows while the row queue has room for every answer in flight
  reg req_lock_q;
  reg [1:0] req_pick_q;
  reg [1:0] req_last_q;
  reg [1:0] req_flight_q;
  reg [1:0] req_drop_q;

  wire [3:0] fifo_count;
  wire fifo_empty;
  // The row queue never fills, because requests reserve room for their answers
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_W-1:0] fifo_head;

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
  reg in_valid_q;
  wire [3:0] reserved = fifo_count + {3'd0, req_flight_q[0]} + {3'd0, req_flight_q[1]} +
      {3'd0, in_valid_q};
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

  // ---------------------------------------------------------------------------
  // Stage 1: read every slot of an arriving row as a header and follow the chain of message
  // starts from each slot, so the parse stage only selects
  // ---------------------------------------------------------------------------

  // Register the answer; answers to requests made before a flush are dropped
  reg [1023:0] in_row_q;
  reg [1:0] in_vc_q;
  reg [2:0] in_first_q;
  reg [3:0] in_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= rb_rsp_valid && !lc_flush && !req_drop_q[1];
    end
  end

  always @(posedge clk) begin
    in_row_q   <= rb_rsp_row;
    in_vc_q    <= rb_rsp_vc[1:0];
    in_first_q <= rb_rsp_first;
    in_count_q <= rb_rsp_count;
  end

  wire row_push = in_valid_q && !lc_flush;
  wire [3:0] in_end = {1'b0, in_first_q} + in_count_q;

  reg [4:0] in_len[0:7];
  reg [4:0] in_next[0:7];
  reg [3:0] in_take[0:7];
  reg [7:0] in_chain[0:7];
  reg [2:0] in_last[0:7];
  reg [7:0] in_ends;
  reg [3:0] in_banks[0:7];
  reg [7:0] in_rd_data;
  reg [7:0] in_clash[0:7];
  reg [7:0] in_bad;
  reg in_cut_valid[0:7];
  reg [2:0] in_cut_pos[0:7];
  reg [OPEN_W-1:0] in_open[0:7];
  reg [2:0] in_lh;
  reg [4:0] in_hi_slot;
  reg [3:0] in_room;
  integer s;
  integer t;
  always @(*) begin
    in_ends = 8'd0;
    in_rd_data = 8'd0;
    in_hi_slot = 5'd0;
    in_room = 4'd0;
    for (s = 0; s < 8; s = s + 1) begin
      in_len[s] = in_row_q[128*s+TBL_H_LEN_LSB+:TBL_MSG_LEN_W];
      in_next[s] = s[4:0] + 5'd1 + in_len[s];
      in_room = in_end - s[3:0] - 4'd1;
      in_take[s] = (in_len[s] < {1'b0, in_room}) ? in_len[s][3:0] : in_room;
      in_ends[s] = (in_next[s] <= {1'b0, in_end});
      in_rd_data[s] = (in_row_q[128*s+TBL_H_OP_LSB+:TBL_H_OP_W] == TBL_OP_RD_RSP) &&
          (in_take[s] != 4'd0);
      in_hi_slot = {1'b0, in_row_q[128*s+TBL_H_ADDR_LSB+4+:4]} + {1'b0, in_take[s]} - 5'd1;
      for (t = 0; t < 4; t = t + 1) begin
        in_banks[s][t] = in_rd_data[s] &&
            (t[1:0] >= in_row_q[128*s+TBL_H_ADDR_LSB+6+:2]) && ({t[2:0], 2'd0} <= in_hi_slot);
      end
    end

    // Walk back from the last slot; a start whose message ends in the row continues the chain
    for (s = 7; s >= 0; s = s - 1) begin
      in_chain[s] = 8'd0;
      in_chain[s][s] = 1'b1;
      in_last[s] = s[2:0];
      for (t = s + 1; t < 8; t = t + 1) begin
        if ((in_next[s] == t[4:0]) && (t[3:0] < in_end)) begin
          in_chain[s] = in_chain[s] | in_chain[t];
          in_last[s]  = in_last[t];
        end
      end
    end

    // Mark pairs of starts that write one bank of one port; in_clash[t][s] has s before t
    for (t = 0; t < 8; t = t + 1) begin
      for (s = 0; s < 8; s = s + 1) begin
        in_clash[t][s] = (s < t) &&
            (in_row_q[128*s+TBL_H_PORT_LSB+:2] == in_row_q[128*t+TBL_H_PORT_LSB+:2]) &&
            ((in_banks[s] & in_banks[t]) != 4'd0);
      end
    end

    // Work out the message that a chain from each slot leaves open at the end of the row
    for (s = 0; s < 8; s = s + 1) begin
      in_lh = in_last[s];
      in_open[s] = {
        !in_ends[in_lh],
        in_next[in_lh] - {1'b0, in_end},
        in_row_q[128*in_lh+TBL_H_ADDR_LSB+4+:4] + in_take[in_lh],
        in_row_q[128*in_lh+TBL_H_OP_LSB+:TBL_H_OP_W] == TBL_OP_RD_RSP,
        in_row_q[128*in_lh+TBL_H_OP_LSB+:TBL_H_OP_W] == TBL_OP_WR_RSP,
        in_row_q[128*in_lh+TBL_H_PORT_LSB+:2],
        in_row_q[128*in_lh+TBL_H_TAG_LSB+:TBL_H_TAG_W],
        in_row_q[128*in_lh+TBL_H_RESP_LSB+:2],
        in_row_q[128*in_lh+TBL_H_POOL],
        in_len[in_lh] + 5'd1
      };
    end

    // For a chain from each slot, find the first start that clashes with an earlier one
    for (s = 0; s < 8; s = s + 1) begin
      for (t = 0; t < 8; t = t + 1)
      in_bad[t] = in_chain[s][t] && ((in_chain[s] & in_clash[t]) != 8'd0);
      in_cut_valid[s] = (in_bad != 8'd0);
      in_cut_pos[s]   = 3'd0;
      for (t = 7; t >= 0; t = t - 1) begin
        if (in_bad[t]) in_cut_pos[s] = t[2:0];
      end
    end
  end

  reg [PRE_W-1:0] in_pre;
  integer f;
  always @(*) begin
    for (f = 0; f < 8; f = f + 1) begin
      in_pre[SLOT_PRE_W*f+:SLOT_PRE_W] = {
        in_chain[f],
        in_open[f],
        in_ends[f],
        in_banks[f],
        in_rd_data[f],
        in_cut_valid[f],
        in_cut_pos[f]
      };
    end
  end

  wire [ROW_W-1:0] row_in = {in_pre, in_vc_q, in_first_q, in_end, in_row_q};
  wire row_pop;

  tbl_axi_out_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(DEPTH),
      .AW   (3)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (lc_flush),
      .push     (row_push),
      .push_data(row_in),
      .pop      (row_pop),
      .head     (fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Stage 2: parse the head row against its VC's open message
  // ---------------------------------------------------------------------------

  wire [1023:0] hd_row = fifo_head[1023:0];
  wire [3:0] hd_end = fifo_head[1027:1024];
  wire [2:0] hd_first = fifo_head[1030:1028];
  wire [1:0] hd_vc = fifo_head[1032:1031];
  wire [PRE_W-1:0] hd_pre = fifo_head[ROW_W-1-:PRE_W];

  reg [7:0] kh_chain[0:7];
  reg [OPEN_W-1:0] kh_open[0:7];
  reg [7:0] kh_ends;
  reg [3:0] kh_banks[0:7];
  reg [7:0] kh_rd_data;
  reg [1:0] kh_op[0:7];
  reg [4:0] kh_len[0:7];
  reg [1:0] kh_port[0:7];
  reg [9:0] kh_tag[0:7];
  reg [1:0] kh_resp[0:7];
  reg kh_pool[0:7];
  reg kh_cut_valid[0:7];
  reg [2:0] kh_cut_pos[0:7];
  integer k;
  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      {kh_chain[k], kh_open[k], kh_ends[k], kh_banks[k], kh_rd_data[k], kh_cut_valid[k],
       kh_cut_pos[k]} = hd_pre[SLOT_PRE_W*k+:SLOT_PRE_W];
      kh_op[k] = hd_row[128*k+TBL_H_OP_LSB+:TBL_H_OP_W];
      kh_len[k] = hd_row[128*k+TBL_H_LEN_LSB+:TBL_MSG_LEN_W];
      kh_port[k] = hd_row[128*k+TBL_H_PORT_LSB+:2];
      kh_tag[k] = hd_row[128*k+TBL_H_TAG_LSB+:TBL_H_TAG_W];
      kh_resp[k] = hd_row[128*k+TBL_H_RESP_LSB+:2];
      kh_pool[k] = hd_row[128*k+TBL_H_POOL];
    end
  end

  // Per-VC open message
  reg [4:0] cx_rem_q[0:3];
  reg cx_rd_q[0:3];
  reg cx_wr_q[0:3];
  reg [1:0] cx_port_q[0:3];
  reg [9:0] cx_tag_q[0:3];
  reg [1:0] cx_resp_q[0:3];
  reg cx_pool_q[0:3];
  reg [4:0] cx_total_q[0:3];
  reg [3:0] cx_slot_q[0:3];

  reg ps_mid_q;
  reg [2:0] ps_pos_q;
  reg fr_full_q;

  // Continue the open message from the first slot
  wire [2:0] pos = ps_mid_q ? ps_pos_q : hd_first;
  wire [4:0] c_rem = cx_rem_q[hd_vc];
  wire c_on = (c_rem != 5'd0);
  wire [3:0] c_room = hd_end - {1'b0, pos};
  wire [4:0] c_take = (c_rem < {1'b0, c_room}) ? c_rem : {1'b0, c_room};
  wire [3:0] c_end = {1'b0, pos} + c_take[3:0];
  wire c_msg_end = c_on && (c_take == c_rem);
  wire c_rd_data = c_on && cx_rd_q[hd_vc];
  wire [1:0] c_port = cx_port_q[hd_vc];
  wire [3:0] c_slot = cx_slot_q[hd_vc];
  wire [4:0] c_slot_end = {1'b0, c_slot} + c_take;
  wire [4:0] c_hi_slot = c_slot_end - 5'd1;
  reg [3:0] c_banks;
  integer q;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      c_banks[q] = c_rd_data && (q[1:0] >= c_slot[3:2]) && ({q[2:0], 2'd0} <= c_hi_slot);
    end
  end

  // Follow the message starts after it
  wire [3:0] h_start = c_on ? c_end : {1'b0, pos};
  wire h_any = (h_start < hd_end);
  wire [7:0] hdr = h_any ? kh_chain[h_start[2:0]] : 8'd0;
  wire lh_ends_open;
  wire [4:0] lh_rem;
  wire [3:0] lh_slot_end;
  wire lh_rd;
  wire lh_wr;
  wire [1:0] lh_port;
  wire [9:0] lh_tag;
  wire [1:0] lh_resp;
  wire lh_pool;
  wire [4:0] lh_total;
  assign {lh_ends_open, lh_rem, lh_slot_end, lh_rd, lh_wr, lh_port, lh_tag, lh_resp, lh_pool,
          lh_total} = kh_open[h_start[2:0]];

  // Stop before the first start that writes a bank already written in this pass, by an earlier
  // start of the chain or by the open message
  wire h_cut_valid = kh_cut_valid[h_start[2:0]];
  wire [2:0] h_cut_pos = kh_cut_pos[h_start[2:0]];
  reg [7:0] bad;
  reg [7:0] keep;
  reg seen_bad;
  always @(*) begin
    seen_bad = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      bad[k] = hdr[k] && ((h_cut_valid && (h_cut_pos == k[2:0])) ||
          (c_rd_data && kh_rd_data[k] && (kh_port[k] == c_port) && ((kh_banks[k] & c_banks) != 4'd0)));
      seen_bad = seen_bad || bad[k];
      keep[k] = hdr[k] && !seen_bad;
    end
  end
  wire pass_done = (bad == 8'd0);
  reg [2:0] cut_pos;
  always @(*) begin
    cut_pos = 3'd0;
    for (k = 7; k >= 0; k = k - 1) begin
      if (bad[k]) cut_pos = k[2:0];
    end
  end

  wire step_go = !fifo_empty && !lc_flush && !fr_full_q;
  assign row_pop = step_go && pass_done;

  // Completions and frees, one lane per slot; the open message uses the lane of its first slot
  reg [ 7:0] ln_valid;
  reg [ 7:0] ln_rd;
  reg [ 7:0] ln_wr;
  reg [15:0] ln_port;
  reg [79:0] ln_tag;
  reg [15:0] ln_resp;
  reg [ 7:0] ln_pool;
  reg [39:0] ln_total;
  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      if (c_msg_end && (pos == k[2:0])) begin
        ln_valid[k] = 1'b1;
        ln_rd[k] = cx_rd_q[hd_vc];
        ln_wr[k] = cx_wr_q[hd_vc];
        ln_port[2*k+:2] = c_port;
        ln_tag[10*k+:10] = cx_tag_q[hd_vc];
        ln_resp[2*k+:2] = cx_resp_q[hd_vc];
        ln_pool[k] = cx_pool_q[hd_vc];
        ln_total[5*k+:5] = cx_total_q[hd_vc];
      end else begin
        ln_valid[k] = keep[k] && kh_ends[k];
        ln_rd[k] = (kh_op[k] == TBL_OP_RD_RSP);
        ln_wr[k] = (kh_op[k] == TBL_OP_WR_RSP);
        ln_port[2*k+:2] = kh_port[k];
        ln_tag[10*k+:10] = kh_tag[k];
        ln_resp[2*k+:2] = kh_resp[k];
        ln_pool[k] = kh_pool[k];
        ln_total[5*k+:5] = kh_len[k] + 5'd1;
      end
    end
  end

  // Find the banks written in this pass; their writers are worked out in the next stage
  reg [15:0] bk_valid;
  integer p;
  always @(*) begin
    for (p = 0; p < 4; p = p + 1) begin
      for (q = 0; q < 4; q = q + 1) begin
        bk_valid[4*p+q] = c_banks[q] && (c_port == p[1:0]);
        for (k = 0; k < 8; k = k + 1) begin
          if (keep[k] && kh_banks[k][q] && (kh_port[k] == p[1:0])) bk_valid[4*p+q] = 1'b1;
        end
      end
    end
  end

  // Work out the open message the VC is left with
  wire lh_open = h_any && pass_done && lh_ends_open;
  wire open_rd = lh_open ? lh_rd : (c_on && !c_msg_end && cx_rd_q[hd_vc]);
  wire [1:0] open_port = lh_open ? lh_port : c_port;
  wire [1:0] open_bank = lh_open ? lh_slot_end[3:2] : c_slot_end[3:2];

  integer v;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_mid_q <= 1'b0;
      ps_pos_q <= 3'd0;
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
      ps_mid_q <= !pass_done;
      ps_pos_q <= cut_pos;
      if (!pass_done) begin
        cx_rem_q[hd_vc] <= 5'd0;
      end else if (lh_open) begin
        cx_rem_q[hd_vc]   <= lh_rem;
        cx_slot_q[hd_vc]  <= lh_slot_end;
        cx_rd_q[hd_vc]    <= lh_rd;
        cx_wr_q[hd_vc]    <= lh_wr;
        cx_port_q[hd_vc]  <= lh_port;
        cx_tag_q[hd_vc]   <= lh_tag;
        cx_resp_q[hd_vc]  <= lh_resp;
        cx_pool_q[hd_vc]  <= lh_pool;
        cx_total_q[hd_vc] <= lh_total;
      end else if (h_any) begin
        cx_rem_q[hd_vc] <= 5'd0;
      end else begin
        cx_rem_q[hd_vc]  <= c_rem - c_take;
        cx_slot_q[hd_vc] <= c_slot_end[3:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: write the read-data banks, hand over completions and sum the frees
  // ---------------------------------------------------------------------------

  reg [1023:0] wb_row_q;
  reg [1:0] wb_vc_q;
  reg [15:0] wb_valid_q;
  reg [7:0] wb_keep_q;
  reg [31:0] wb_banks_q;
  reg [3:0] wb_c_banks_q;
  reg [1:0] wb_c_port_q;
  reg [7:0] wb_c_tag_q;
  reg [2:0] wb_c_rot_q;
  reg [3:0] wb_c_slot_q;
  reg wb_save_q;
  reg [3:0] wb_save_bank_q;
  reg [7:0] cp_rd_q;
  reg [7:0] cp_wr_q;
  reg [15:0] cp_port_q;
  reg [79:0] cp_tag_q;
  reg [15:0] cp_resp_q;
  reg [7:0] fl_valid_q;
  reg [7:0] fl_pool_q;
  reg [39:0] fl_total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_vc_q <= 2'd0;
      wb_valid_q <= 16'd0;
      wb_save_q <= 1'b0;
      cp_rd_q <= 8'd0;
      cp_wr_q <= 8'd0;
      fl_valid_q <= 8'd0;
    end else begin
      wb_vc_q <= hd_vc;
      wb_valid_q <= step_go ? bk_valid : 16'd0;
      wb_save_q <= step_go && pass_done && open_rd;
      cp_rd_q <= step_go ? (ln_valid & ln_rd) : 8'd0;
      cp_wr_q <= step_go ? (ln_valid & ln_wr) : 8'd0;
      fl_valid_q <= step_go ? ln_valid : 8'd0;
    end
  end

  always @(posedge clk) begin
    wb_row_q  <= hd_row;
    wb_keep_q <= keep;
    for (k = 0; k < 8; k = k + 1) wb_banks_q[4*k+:4] <= kh_banks[k];
    wb_c_banks_q <= c_banks;
    wb_c_port_q <= c_port;
    wb_c_tag_q <= cx_tag_q[hd_vc][7:0];
    wb_c_rot_q <= pos - c_slot[2:0];
    wb_c_slot_q <= c_slot;
    wb_save_bank_q <= {open_port, open_bank};
    cp_port_q <= ln_port;
    cp_tag_q <= ln_tag;
    cp_resp_q <= ln_resp;
    fl_pool_q <= ln_pool;
    fl_total_q <= ln_total;
  end

  // Give every bank of every port its writer, the rotation from row slots to block slots and
  // the slots that come from the VC's open RAM row
  reg [127:0] bk_tag;
  reg [47:0] bk_rot;
  reg [63:0] bk_part;
  reg [1:0] wb_port;
  reg [7:0] wb_tag;
  reg [2:0] wb_slot;
  integer j;
  always @(*) begin
    for (p = 0; p < 4; p = p + 1) begin
      for (q = 0; q < 4; q = q + 1) begin
        bk_tag[8*(4*p+q)+:8]  = 8'd0;
        bk_rot[3*(4*p+q)+:3]  = 3'd0;
        bk_part[4*(4*p+q)+:4] = 4'd0;
        if (wb_c_banks_q[q] && (wb_c_port_q == p[1:0])) begin
          bk_tag[8*(4*p+q)+:8] = wb_c_tag_q;
          bk_rot[3*(4*p+q)+:3] = wb_c_rot_q;
          if (q[1:0] == wb_c_slot_q[3:2]) begin
            for (j = 0; j < 4; j = j + 1) bk_part[4*(4*p+q)+j] = (j[1:0] < wb_c_slot_q[1:0]);
          end
        end
        for (k = 0; k < 8; k = k + 1) begin
          wb_port = wb_row_q[128*k+TBL_H_PORT_LSB+:2];
          wb_tag  = wb_row_q[128*k+TBL_H_TAG_LSB+:8];
          wb_slot = wb_row_q[128*k+TBL_H_ADDR_LSB+4+:3];
          if (wb_keep_q[k] && wb_banks_q[4*k+q] && (wb_port == p[1:0])) begin
            bk_tag[8*(4*p+q)+:8] = wb_tag;
            bk_rot[3*(4*p+q)+:3] = k[2:0] + 3'd1 - wb_slot;
          end
        end
      end
    end
  end

  // Build each bank row from the row slots and the open RAM row
  reg [511:0] cx_part_q[0:3];
  reg [8191:0] bank_data;
  reg [2:0] src;
  always @(*) begin
    src = 3'd0;
    for (k = 0; k < 16; k = k + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        src = {k[0], 2'd0} + j[2:0] + bk_rot[3*k+:3];
        if (bk_part[4*k+j]) bank_data[512*k+128*j+:128] = cx_part_q[wb_vc_q][128*j+:128];
        else bank_data[512*k+128*j+:128] = wb_row_q[128*src+:128];
      end
    end
  end

  // Keep the RAM row that a read answer left open at the end of the row
  always @(posedge clk) begin
    if (wb_save_q) cx_part_q[wb_vc_q] <= bank_data[512*wb_save_bank_q+:512];
  end

  assign sg_bank_valid = wb_valid_q;
  assign sg_bank_tag = bk_tag;
  assign sg_bank_data = bank_data;
  assign sg_cpl_rd = cp_rd_q;
  assign sg_cpl_wr = cp_wr_q;
  assign sg_cpl_port = cp_port_q;
  assign sg_cpl_tag = cp_tag_q;
  assign sg_cpl_resp = cp_resp_q;

  // Sum the slots of the messages that ended, per pool
  reg [ACC_W-1:0] fl_sum0;
  reg [ACC_W-1:0] fl_sum1;
  always @(*) begin
    fl_sum0 = {ACC_W{1'b0}};
    fl_sum1 = {ACC_W{1'b0}};
    for (k = 0; k < 8; k = k + 1) begin
      if (fl_valid_q[k] && !fl_pool_q[k])
        fl_sum0 = fl_sum0 + {{(ACC_W - 5) {1'b0}}, fl_total_q[5*k+:5]};
      if (fl_valid_q[k] && fl_pool_q[k])
        fl_sum1 = fl_sum1 + {{(ACC_W - 5) {1'b0}}, fl_total_q[5*k+:5]};
    end
  end

  reg [1:0] fs_vc_q;
  reg [ACC_W-1:0] fs_sum0_q;
  reg [ACC_W-1:0] fs_sum1_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_vc_q   <= 2'd0;
      fs_sum0_q <= {ACC_W{1'b0}};
      fs_sum1_q <= {ACC_W{1'b0}};
    end else if (lc_flush) begin
      fs_sum0_q <= {ACC_W{1'b0}};
      fs_sum1_q <= {ACC_W{1'b0}};
    end else begin
      fs_vc_q   <= wb_vc_q;
      fs_sum0_q <= fl_sum0;
      fs_sum1_q <= fl_sum1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: return freed slots per VC and pool, up to 31 in one report
  // ---------------------------------------------------------------------------

  reg [ACC_W-1:0] fr_acc_q[0:7];
  reg [7:0] fr_nz_q;
  reg [2:0] fr_ptr_q;

  // Pick from flags registered with the counts, to keep the compare off the loop
  reg fr_valid;
  reg [2:0] fr_idx;
  always @(*) begin
    fr_valid = 1'b0;
    fr_idx   = fr_ptr_q;
    for (f = 7; f >= 0; f = f - 1) begin
      if (fr_nz_q[fr_ptr_q+f[2:0]]) begin
        fr_valid = 1'b1;
        fr_idx   = fr_ptr_q + f[2:0];
      end
    end
  end

  reg [4:0] fr_cnt_of[0:7];
  reg [ACC_W-1:0] fr_next[0:7];
  reg fr_high;
  always @(*) begin
    fr_high = 1'b0;
    for (f = 0; f < 8; f = f + 1) begin
      fr_cnt_of[f] = (fr_acc_q[f] > 9'd31) ? 5'd31 : fr_acc_q[f][4:0];
      fr_next[f] = fr_acc_q[f] -
          ((fr_valid && (fr_idx == f[2:0])) ? {{(ACC_W - 5) {1'b0}}, fr_cnt_of[f]} : {ACC_W{1'b0}}) +
          ((f[2:1] == fs_vc_q) ? (f[0] ? fs_sum1_q : fs_sum0_q) : {ACC_W{1'b0}});

      // Hold the parse while any count is past half range. The flag is a cycle late, so up to
      // four passes of at most 39 slots per pool may still arrive.
      fr_high = fr_high || fr_acc_q[f][ACC_W-1];
    end
  end
  wire [4:0] fr_cnt = fr_cnt_of[fr_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < 8; f = f + 1) fr_acc_q[f] <= {ACC_W{1'b0}};
      fr_nz_q   <= 8'd0;
      fr_ptr_q  <= 3'd0;
      fr_full_q <= 1'b0;
    end else if (lc_flush) begin
      for (f = 0; f < 8; f = f + 1) fr_acc_q[f] <= {ACC_W{1'b0}};
      fr_nz_q   <= 8'd0;
      fr_full_q <= 1'b0;
    end else begin
      for (f = 0; f < 8; f = f + 1) begin
        fr_acc_q[f] <= fr_next[f];
        fr_nz_q[f]  <= (fr_next[f] != {ACC_W{1'b0}});
      end
      if (fr_valid) fr_ptr_q <= fr_idx + 3'd1;
      fr_full_q <= fr_high;
    end
  end

  // Frees stop with the flush that empties the receive buffer
  assign cn_free_valid = fr_valid && !lc_flush;
  assign cn_free_vc = {1'b1, fr_idx[2:1]};
  assign cn_free_pool = fr_idx[0];
  assign cn_free_cnt = fr_cnt;

endmodule
