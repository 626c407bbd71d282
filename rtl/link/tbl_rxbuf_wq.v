// Receive buffer row-write queue

module tbl_rxbuf_wq (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [7:0] wq_push,
    input wire [8*1024-1:0] wq_stage_row,
    input wire [7:0] wq_push_last,
    input wire [7:0] wq_push_held,
    output wire [7:0] wq_push_taken,
    input wire wq_commit,
    input wire wq_abort,
    output wire [1:0] wq_held_count,
    output wire [1023:0] wq_held_row,
    output wire wq_drop,
    input wire wq_pop,
    input wire wq_pop_sure,
    output wire wq_head_valid,
    output wire [2:0] wq_head_vc,
    output wire [1023:0] wq_head_row,
    output wire wq_head_held,
    output wire [4:0] wq_count
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NV = TBL_NUM_VC;
  localparam integer DEPTH = TBL_RB_WQ_DEPTH;
  localparam integer RW = TBL_BEAT_W;
  localparam integer PTR_W = 4;
  localparam [4:0] DEPTH_N = DEPTH[4:0];

  reg [DEPTH*RW-1:0] wq_row_q;
  reg [2:0] wq_vc_q[0:DEPTH-1];
  reg [PTR_W-1:0] wq_rd_q;
  reg [PTR_W-1:0] wq_wr_q;
  reg [4:0] wq_cnt_q;
  reg [4:0] wq_cnt_dec_q;
  reg [PTR_W-1:0] wq_rd_inc_q;
  reg [1:0] wq_held_q;
  reg [DEPTH-1:0] wq_held_at_q;

  integer v;
  integer i;
  integer e;

  // Order the pushing VCs and take those that fit. Only a pop known from
  // registers counts toward the room, which keeps the late pop off this
  // path. The writer forces that pop whenever the room could run short.
  // The rows taken are a prefix of the pushing VCs, so each order is a count
  // of the pushes before it, and no take waits for the takes before it.
  // The row of the VC whose message is open at the end of the beat goes
  // after every other row of the beat, so a held row, which holds slots of
  // that message, is always among the newest. That VC is known early from
  // the unpacker's registers, which keeps the mask off the late push.
  reg [NV-1:0] wq_taken;
  reg [NV-1:0] wq_push_open;
  reg [4:0] wq_held_n;
  reg [PTR_W-1:0] wq_wr_base;
  reg [4:0] wq_cnt_base;
  reg [4:0] wq_cnt_dec_base;

  // Take back the held rows at an abort
  always @* begin
    wq_held_n = {3'd0, wq_held_q};
    wq_wr_base = wq_abort ? wq_wr_q - wq_held_n[PTR_W-1:0] : wq_wr_q;
    wq_cnt_base = wq_abort ? wq_cnt_q - wq_held_n : wq_cnt_q;
    wq_cnt_dec_base = wq_abort ? wq_cnt_dec_q - wq_held_n : wq_cnt_dec_q;
  end

  // Work out from registers, for each case of abort and sure pop, the free
  // orders and each entry's distance from the write pointer, one-hot. The
  // late abort and pop then only choose among them, and a row's place needs
  // no adder.
  reg [NV-1:0] wq_room_case[0:3];
  reg [NV-1:0] wq_dist_case[0:1][0:DEPTH-1];
  reg [4:0] wq_space_case[0:3];
  reg [4:0] wq_cnt_case;
  reg [PTR_W-1:0] wq_wr_case;
  reg [PTR_W-1:0] wq_dist;
  integer c;

  always @* begin
    for (c = 0; c < 4; c = c + 1) begin
      wq_cnt_case = c[1] ? wq_cnt_q - wq_held_n : wq_cnt_q;
      wq_space_case[c] = DEPTH_N - wq_cnt_case + {4'd0, c[0]};
      for (i = 0; i < NV; i = i + 1) wq_room_case[c][i] = ({1'b0, i[3:0]} < wq_space_case[c]);
    end
    for (c = 0; c < 2; c = c + 1) begin
      wq_wr_case = c[0] ? wq_wr_q - wq_held_n[PTR_W-1:0] : wq_wr_q;
      for (e = 0; e < DEPTH; e = e + 1) begin
        wq_dist = e[PTR_W-1:0] - wq_wr_case;
        for (i = 0; i < NV; i = i + 1) wq_dist_case[c][e][i] = (wq_dist == i[PTR_W-1:0]);
      end
    end
  end

  wire [1:0] wq_case = {wq_abort, wq_pop_sure};
  wire [NV-1:0] wq_room = wq_room_case[wq_case];
  wire [4:0] wq_space = wq_space_case[wq_case];

  // Count the pushes before each VC one-hot, inside groups of four VCs, and move each
  // group's counts by the one-hot sum of the groups before rather than through a chain of
  // all eight. The open VC's row is placed last.
  localparam integer GROUP = 4;
  localparam integer NUM_GROUP = NV / GROUP;
  reg [NV-1:0] wq_local[0:NV-1];
  reg [NV-1:0] wq_group_total[0:NUM_GROUP-1];
  reg [NV-1:0] wq_group_base[0:NUM_GROUP];
  reg [NV-1:0] wq_rank[0:NV-1];
  reg [NV-1:0] wq_pos[0:NV-1];
  reg [1:0] wq_push_pair[0:NV/2-1];
  reg [3:0] wq_push_n;
  integer g;
  integer j;
  integer k;

  always @* begin
    for (v = 0; v < NV; v = v + 1) wq_push_open[v] = wq_push[v] & ~wq_push_last[v];
    for (v = 0; v < NV; v = v + 1) begin
      if (v % GROUP == 0) wq_local[v] = {{(NV - 1) {1'b0}}, 1'b1};
      else if (wq_push_open[v-1]) wq_local[v] = {wq_local[v-1][NV-2:0], 1'b0};
      else wq_local[v] = wq_local[v-1];
      if (v % GROUP == GROUP - 1)
        wq_group_total[v/GROUP] = wq_push_open[v] ? {wq_local[v][NV-2:0], 1'b0} : wq_local[v];
    end

    wq_group_base[0] = {{(NV - 1) {1'b0}}, 1'b1};
    for (g = 0; g < NUM_GROUP; g = g + 1) begin
      for (k = 0; k < NV; k = k + 1) begin
        wq_group_base[g+1][k] = 1'b0;
        for (j = 0; j <= k; j = j + 1)
        wq_group_base[g+1][k] = wq_group_base[g+1][k] |
            (wq_group_base[g][k-j] & wq_group_total[g][j]);
      end
    end

    for (v = 0; v < NV; v = v + 1) begin
      for (k = 0; k < NV; k = k + 1) begin
        wq_rank[v][k] = 1'b0;
        for (j = 0; j < GROUP && j <= k; j = j + 1)
        wq_rank[v][k] = wq_rank[v][k] | (wq_group_base[v/GROUP][k-j] & wq_local[v][j]);
      end
    end

    for (v = 0; v < NV; v = v + 1) begin
      wq_pos[v]   = wq_push_last[v] ? wq_group_base[NUM_GROUP] : wq_rank[v];
      wq_taken[v] = wq_push[v] && |(wq_pos[v] & wq_room);
    end

    // Add the pushes as a tree, because they arrive late
    for (v = 0; v < NV / 2; v = v + 1)
    wq_push_pair[v] = {1'b0, wq_push[2*v]} + {1'b0, wq_push[2*v+1]};
    wq_push_n = ({2'd0, wq_push_pair[0]} + {2'd0, wq_push_pair[1]}) +
        ({2'd0, wq_push_pair[2]} + {2'd0, wq_push_pair[3]});
  end

  // Add the pushes to every base beside the compare with the room, rather than after it. When
  // the pushes exceed the room, the queue ends full.
  wire wq_over = ({1'b0, wq_push_n} > wq_space);
  wire [4:0] wq_full_n = DEPTH_N + {4'd0, wq_pop_sure};
  wire [4:0] wq_cnt_dec2_base = wq_cnt_dec_base - 5'd1;
  wire [4:0] wq_sum = wq_cnt_base + {1'b0, wq_push_n};
  wire [4:0] wq_sum_dec = wq_cnt_dec_base + {1'b0, wq_push_n};
  wire [4:0] wq_sum_dec2 = wq_cnt_dec2_base + {1'b0, wq_push_n};
  wire [PTR_W-1:0] wq_wr_full = wq_wr_base + wq_space[PTR_W-1:0];

  // Place each taken row at the entry whose distance equals its order
  reg [NV-1:0] wq_sel[0:DEPTH-1];
  reg [2:0] wq_in_vc[0:DEPTH-1];
  reg [NV-1:0] wq_at[0:DEPTH-1];

  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      wq_at[e] = wq_abort ? wq_dist_case[1][e] : wq_dist_case[0][e];
      wq_in_vc[e] = 3'd0;
      for (v = 0; v < NV; v = v + 1) begin
        wq_sel[e][v] = wq_push[v] && |(wq_pos[v] & wq_at[e] & wq_room);
        if (wq_sel[e][v]) wq_in_vc[e] = wq_in_vc[e] | v[2:0];
      end
    end
  end

  // Register the entry selects and write the pushed rows into their entries a cycle later.
  // The gather registers the rows of every beat (wq_stage_row), so the late push drives only
  // the selects and not the enables of 16 rows of 1,024 bits. An entry whose row is still in
  // this stage is read from the stage.
  reg [NV-1:0] wq_stage_sel_q[0:DEPTH-1];
  reg [RW-1:0] wq_row_d[0:DEPTH-1];
  reg [DEPTH-1:0] wq_staged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < DEPTH; e = e + 1) wq_stage_sel_q[e] <= {NV{1'b0}};
    end else if (lc_flush) begin
      for (e = 0; e < DEPTH; e = e + 1) wq_stage_sel_q[e] <= {NV{1'b0}};
    end else begin
      for (e = 0; e < DEPTH; e = e + 1) wq_stage_sel_q[e] <= wq_sel[e];
    end
  end

  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      wq_staged[e] = |wq_stage_sel_q[e];
      wq_row_d[e]  = {RW{1'b0}};
      for (v = 0; v < NV; v = v + 1)
      wq_row_d[e] = wq_row_d[e] | (wq_stage_row[RW*v+:RW] & {RW{wq_stage_sel_q[e][v]}});
      if (!wq_staged[e]) wq_row_d[e] = wq_row_q[RW*e+:RW];
    end
  end

  // Advance pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_rd_q <= {PTR_W{1'b0}};
      wq_wr_q <= {PTR_W{1'b0}};
      wq_cnt_q <= 5'd0;
      wq_cnt_dec_q <= 5'h1f;
      wq_rd_inc_q <= {{(PTR_W - 1) {1'b0}}, 1'b1};
    end else if (lc_flush) begin
      wq_rd_q <= {PTR_W{1'b0}};
      wq_wr_q <= {PTR_W{1'b0}};
      wq_cnt_q <= 5'd0;
      wq_cnt_dec_q <= 5'h1f;
      wq_rd_inc_q <= {{(PTR_W - 1) {1'b0}}, 1'b1};
    end else begin
      // The late pop only chooses between counts added from registers
      if (wq_pop) begin
        wq_rd_q <= wq_rd_inc_q;
        wq_rd_inc_q <= wq_rd_inc_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      wq_wr_q <= wq_over ? wq_wr_full : wq_wr_base + wq_push_n;
      if (wq_pop) begin
        wq_cnt_q <= wq_over ? wq_full_n - 5'd1 : wq_sum_dec;
        wq_cnt_dec_q <= wq_over ? wq_full_n - 5'd2 : wq_sum_dec2;
      end else begin
        wq_cnt_q <= wq_over ? wq_full_n : wq_sum;
        wq_cnt_dec_q <= wq_over ? wq_full_n - 5'd1 : wq_sum_dec;
      end
    end
  end

  // Count the held rows and mark them. A commit releases them, and an abort
  // takes them back above.
  wire wq_held_in = |(wq_taken & wq_push_held);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_held_q <= 2'd0;
      wq_held_at_q <= {DEPTH{1'b0}};
    end else if (lc_flush) begin
      wq_held_q <= 2'd0;
      wq_held_at_q <= {DEPTH{1'b0}};
    end else begin
      wq_held_q <= ((wq_commit || wq_abort) ? 2'd0 : wq_held_q) + {1'b0, wq_held_in};
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (|wq_sel[e]) wq_held_at_q[e] <= |(wq_sel[e] & wq_push_held);
        else if (wq_commit || wq_abort) wq_held_at_q[e] <= 1'b0;
      end
    end
  end

  // Store rows and their VCs
  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (wq_staged[e]) wq_row_q[RW*e+:RW] <= wq_row_d[e];
      if (|wq_sel[e]) wq_vc_q[e] <= wq_in_vc[e];
    end
  end

  assign wq_push_taken = wq_taken;
  assign wq_drop = |(wq_push & ~wq_taken);
  assign wq_head_valid = (wq_cnt_q != 5'd0);
  assign wq_head_held = wq_held_at_q[wq_rd_q];
  assign wq_held_count = wq_held_q;

  // Read the head row and the oldest held row, which is read at an abort to restore the
  // part of it that was whole before the open message. The entry and its stage selects are
  // chosen from registers, so a staged row reaches these outputs through one AND-OR.
  wire [PTR_W-1:0] wq_held_first = wq_wr_q - wq_held_n[PTR_W-1:0];
  wire [NV-1:0] wq_head_sel = wq_stage_sel_q[wq_rd_q];
  wire [NV-1:0] wq_held_sel = wq_stage_sel_q[wq_held_first];
  reg [RW-1:0] wq_head_d;
  reg [RW-1:0] wq_held_d;

  always @* begin
    wq_head_d = wq_staged[wq_rd_q] ? {RW{1'b0}} : wq_row_q[RW*wq_rd_q+:RW];
    wq_held_d = wq_staged[wq_held_first] ? {RW{1'b0}} : wq_row_q[RW*wq_held_first+:RW];
    for (v = 0; v < NV; v = v + 1) begin
      wq_head_d = wq_head_d | (wq_stage_row[RW*v+:RW] & {RW{wq_head_sel[v]}});
      wq_held_d = wq_held_d | (wq_stage_row[RW*v+:RW] & {RW{wq_held_sel[v]}});
    end
  end

  assign wq_held_row = wq_held_d;
  assign wq_head_vc = wq_vc_q[wq_rd_q];
  assign wq_head_row = wq_head_d;
  assign wq_count = wq_cnt_q;

endmodule
