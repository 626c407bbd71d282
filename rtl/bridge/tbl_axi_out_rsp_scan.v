// Outbound bridge response row scan

module tbl_axi_out_rsp_scan #(
    parameter integer ROW_W = 1433
) (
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
    input wire row_pop,
    output wire [ROW_W-1:0] row_head,
    output wire row_empty
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 5;
  localparam integer OPEN_W = TBL_OB_OPEN_W;
  localparam integer SLOT_PRE_W = TBL_OB_SLOT_PRE_W;
  localparam integer PRE_W = TBL_OB_PRE_W;

  // Request rows while the row queue has room for every answer in flight. The round robin
  // picks the VC a cycle ahead, so the request leaves from flops. When the VC picked is no
  // longer available, the lowest available VC is asked for instead.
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

  reg in_valid_q;
  wire [3:0] avail = rb_vc_avail[7:4];
  wire [3:0] reserved = fifo_count + {3'd0, req_flight_q[0]} + {3'd0, req_flight_q[1]} +
      {3'd0, in_valid_q};
  wire room = (reserved < DEPTH[3:0]);
  wire [1:0] req_first = avail[0] ? 2'd0 : avail[1] ? 2'd1 : avail[2] ? 2'd2 : 2'd3;
  wire [1:0] req_vc = (req_lock_q || avail[req_pick_q]) ? req_pick_q : req_first;
  // A request in the flush cycle is left on, which keeps the flush off the request path. Its
  // answer comes back two cycles later and is dropped with the others asked before the flush.
  assign cn_req_valid = room && (req_lock_q || (|avail));
  assign cn_req_vc = {1'b1, req_vc};
  wire req_take = cn_req_valid && cn_req_ready;

  // Pick the next VC round robin after the last one taken, both for a request taken now and
  // for none, so the late ready only chooses
  wire [1:0] req_last_n = req_take ? req_vc : req_last_q;
  reg [1:0] pick_taken;
  reg [1:0] pick_kept;
  reg [1:0] rr_idx;
  integer r;
  always @(*) begin
    pick_taken = req_vc;
    pick_kept = req_last_q;
    rr_idx = 2'd0;
    for (r = 3; r >= 0; r = r - 1) begin
      rr_idx = req_vc + 2'd1 + r[1:0];
      if (avail[rr_idx]) pick_taken = rr_idx;
      rr_idx = req_last_q + 2'd1 + r[1:0];
      if (avail[rr_idx]) pick_kept = rr_idx;
    end
  end
  wire [1:0] free_pick = req_take ? pick_taken : pick_kept;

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
      req_last_q   <= req_last_n;
      req_lock_q   <= cn_req_valid && !cn_req_ready;
      req_pick_q   <= (cn_req_valid && !cn_req_ready) ? req_vc : free_pick;
    end
  end


  // Read every slot of an arriving row as a header and follow the chain of message starts
  // from each slot, so the parse stage only selects

  // Decode the length fields and walk the chains ahead of the answer's register
  // Only the bank clashes and the cut are left after the register, so the row queue's head
  // is loaded from a short path.
  wire [3:0] rsp_end = {1'b0, rb_rsp_first} + rb_rsp_count;
  reg [4:0] rsp_len[0:7];
  reg [4:0] rsp_next[0:7];
  reg [3:0] rsp_room[0:7];
  reg [3:0] rsp_take[0:7];
  reg [7:0] rsp_ends;
  reg [7:0] rsp_rd_data;
  reg [3:0] rsp_banks[0:7];
  reg [7:0] rsp_link[0:7];
  reg [OPEN_W-1:0] rsp_open_at[0:7];
  reg [7:0] rsp_chain[0:7];
  reg [2:0] rsp_last[0:7];
  reg [OPEN_W-1:0] rsp_open[0:7];
  reg [4:0] rsp_hi_slot;
  integer s;
  integer t;
  always @(*) begin
    rsp_ends = 8'd0;
    rsp_rd_data = 8'd0;
    rsp_hi_slot = 5'd0;
    for (s = 0; s < 8; s = s + 1) begin
      rsp_len[s] = rb_rsp_row[128*s+TBL_H_LEN_LSB+:TBL_MSG_LEN_W];
      rsp_next[s] = s[4:0] + 5'd1 + rsp_len[s];
      rsp_room[s] = rsp_end - s[3:0] - 4'd1;
      rsp_take[s] = (rsp_len[s] < {1'b0, rsp_room[s]}) ? rsp_len[s][3:0] : rsp_room[s];
      rsp_ends[s] = (rsp_next[s] <= {1'b0, rsp_end});
      rsp_rd_data[s] = (rb_rsp_row[128*s+TBL_H_OP_LSB+:TBL_H_OP_W] == TBL_OP_RD_RSP) &&
          (rsp_take[s] != 4'd0);
      rsp_hi_slot = {1'b0, rb_rsp_row[128*s+TBL_H_ADDR_LSB+4+:4]} + {1'b0, rsp_take[s]} - 5'd1;
      for (t = 0; t < 4; t = t + 1) begin
        rsp_banks[s][t] = rsp_rd_data[s] &&
            (t[1:0] >= rb_rsp_row[128*s+TBL_H_ADDR_LSB+6+:2]) && ({t[2:0], 2'd0} <= rsp_hi_slot);
      end

      // Mark the later start that the message from each slot runs into within the row
      for (t = 0; t < 8; t = t + 1) begin
        rsp_link[s][t] = (t > s) && (rsp_next[s] == t[4:0]) && (t[3:0] < rsp_end);
      end

      // Work out the message that is left open at the end of the row if this slot is the last
      // start
      rsp_open_at[s] = {
        !rsp_ends[s],
        rsp_next[s] - {1'b0, rsp_end},
        rb_rsp_row[128*s+TBL_H_ADDR_LSB+4+:4] + rsp_take[s],
        rb_rsp_row[128*s+TBL_H_OP_LSB+:TBL_H_OP_W] == TBL_OP_RD_RSP,
        rb_rsp_row[128*s+TBL_H_OP_LSB+:TBL_H_OP_W] == TBL_OP_WR_RSP,
        rb_rsp_row[128*s+TBL_H_PORT_LSB+:2],
        rb_rsp_row[128*s+TBL_H_TAG_LSB+:TBL_H_TAG_W],
        rb_rsp_row[128*s+TBL_H_RESP_LSB+:2],
        rb_rsp_row[128*s+TBL_H_POOL],
        rsp_len[s] + 5'd1
      };
    end

    // Walk back from the last slot; a start whose message ends in the row continues the chain
    for (s = 7; s >= 0; s = s - 1) begin
      rsp_chain[s] = 8'd0;
      rsp_chain[s][s] = 1'b1;
      rsp_last[s] = s[2:0];
      for (t = s + 1; t < 8; t = t + 1) begin
        if (rsp_link[s][t]) begin
          rsp_chain[s] = rsp_chain[s] | rsp_chain[t];
          rsp_last[s]  = rsp_last[t];
        end
      end
    end

    // Take the message left open by a chain from its last start
    for (s = 0; s < 8; s = s + 1) begin
      rsp_open[s] = rsp_open_at[rsp_last[s]];
    end
  end

  // Register the answer; answers to requests made before a flush are dropped
  reg [1023:0] in_row_q;
  reg [1:0] in_vc_q;
  reg [2:0] in_first_q;
  reg [3:0] in_end_q;
  reg [7:0] in_ends_q;
  reg [7:0] in_rd_data_q;
  reg [3:0] in_banks_q[0:7];
  reg [7:0] in_chain_q[0:7];
  reg [OPEN_W-1:0] in_open_q[0:7];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= rb_rsp_valid && !lc_flush && !req_drop_q[1];
    end
  end

  always @(posedge clk) begin
    in_row_q <= rb_rsp_row;
    in_vc_q <= rb_rsp_vc[1:0];
    in_first_q <= rb_rsp_first;
    in_end_q <= rsp_end;
    in_ends_q <= rsp_ends;
    in_rd_data_q <= rsp_rd_data;
    for (s = 0; s < 8; s = s + 1) begin
      in_banks_q[s] <= rsp_banks[s];
      in_chain_q[s] <= rsp_chain[s];
      in_open_q[s]  <= rsp_open[s];
    end
  end

  wire row_push = in_valid_q && !lc_flush;
  wire [3:0] in_end = in_end_q;

  reg [7:0] in_clash[0:7];
  reg [7:0] in_bad;
  reg in_cut_valid[0:7];
  reg [2:0] in_cut_pos[0:7];
  always @(*) begin
    // Mark pairs of starts that write one bank of one port; in_clash[t][s] has s before t
    for (t = 0; t < 8; t = t + 1) begin
      for (s = 0; s < 8; s = s + 1) begin
        in_clash[t][s] = (s < t) &&
            (in_row_q[128*s+TBL_H_PORT_LSB+:2] == in_row_q[128*t+TBL_H_PORT_LSB+:2]) &&
            ((in_banks_q[s] & in_banks_q[t]) != 4'd0);
      end
    end

    // For a chain from each slot, find the first start that clashes with an earlier one
    for (s = 0; s < 8; s = s + 1) begin
      for (t = 0; t < 8; t = t + 1)
      in_bad[t] = in_chain_q[s][t] && ((in_chain_q[s] & in_clash[t]) != 8'd0);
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
        in_chain_q[f],
        in_open_q[f],
        in_ends_q[f],
        in_banks_q[f],
        in_rd_data_q[f],
        in_cut_valid[f],
        in_cut_pos[f]
      };
    end
  end

  wire [ROW_W-1:0] row_in = {in_pre, in_vc_q, in_first_q, in_end, in_row_q};

  tbl_axi_out_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(DEPTH),
      .AW   (3),
      .SHIFT(1)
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

  assign row_head  = fifo_head;
  assign row_empty = fifo_empty;

endmodule
