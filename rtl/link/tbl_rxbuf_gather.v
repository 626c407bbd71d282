// Receive buffer tail rows

module tbl_rxbuf_gather (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire up_valid,
    input wire [7:0] up_slot_valid,
    input wire [23:0] up_slot_vc,
    input wire [1023:0] up_slots,
    output wire [8*1024-1:0] ga_tail_row,
    output wire [8*3-1:0] ga_tail_cnt,
    output wire [8*3-1:0] ga_tail_cnt_next,
    output wire [7:0] ga_done,
    output wire [8*1024-1:0] ga_done_row
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS = TBL_BEAT_SLOTS;
  localparam integer NV = TBL_NUM_VC;
  localparam integer SW = TBL_SLOT_W;
  localparam integer RW = TBL_BEAT_W;

  reg [NV*RW-1:0] ga_tail_q;
  reg [2:0] ga_cnt_q[0:NV-1];

  integer v;
  integer k;
  integer j;
  integer p;

  // Place each slot after the tail and the earlier slots of its VC
  reg [NS-1:0] ga_slot_on;
  reg [NV*NS-1:0] ga_match;
  reg [3:0] ga_place[0:NV-1][0:NS-1];
  reg [3:0] ga_count[0:NV-1];

  always @* begin
    for (k = 0; k < NS; k = k + 1) begin
      ga_slot_on[k] = up_valid && up_slot_valid[k];
    end
    for (v = 0; v < NV; v = v + 1) begin
      for (k = 0; k < NS; k = k + 1) begin
        ga_match[NS*v+k] = ga_slot_on[k] && (up_slot_vc[3*k+:3] == v[2:0]);
      end
      ga_count[v] = 4'd0;
      for (k = 0; k < NS; k = k + 1) begin
        ga_place[v][k] = {1'b0, ga_cnt_q[v]} + ga_count[v];
        ga_count[v] = ga_count[v] + {3'd0, ga_match[NS*v+k]};
      end
    end
  end

  // Steer each slot to its place in the tail row of its VC. A place gets at
  // most one slot per beat, because a VC receives at most 8 slots.
  reg [2:0] ga_in_from[0:NV-1][0:NS-1];
  reg [SW-1:0] ga_in_slot[0:NV-1][0:NS-1];
  reg [NS-1:0] ga_in_we[0:NV-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      for (p = 0; p < NS; p = p + 1) begin
        ga_in_from[v][p] = 3'd0;
        ga_in_we[v][p]   = 1'b0;
        for (j = 0; j < NS; j = j + 1) begin
          if (ga_match[NS*v+j] && (ga_place[v][j][2:0] == p[2:0])) begin
            ga_in_from[v][p] = ga_in_from[v][p] | j[2:0];
            ga_in_we[v][p]   = 1'b1;
          end
        end
        ga_in_slot[v][p] = up_slots[SW*ga_in_from[v][p]+:SW];
      end
    end
  end

  // Build the completed rows from old and new slots
  reg [4:0] ga_sum[0:NV-1];
  reg [NV*RW-1:0] ga_done_r;

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      ga_sum[v] = {2'd0, ga_cnt_q[v]} + {1'b0, ga_count[v]};
      for (p = 0; p < NS; p = p + 1) begin
        if (p[2:0] < ga_cnt_q[v]) ga_done_r[RW*v+SW*p+:SW] = ga_tail_q[RW*v+SW*p+:SW];
        else ga_done_r[RW*v+SW*p+:SW] = ga_in_slot[v][p];
      end
    end
  end

  // Update tail counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < NV; v = v + 1) ga_cnt_q[v] <= 3'd0;
    end else if (lc_flush) begin
      for (v = 0; v < NV; v = v + 1) ga_cnt_q[v] <= 3'd0;
    end else begin
      for (v = 0; v < NV; v = v + 1) ga_cnt_q[v] <= ga_sum[v][2:0];
    end
  end

  // Write slots into the tail rows
  always @(posedge clk) begin
    for (v = 0; v < NV; v = v + 1) begin
      for (p = 0; p < NS; p = p + 1) begin
        if (ga_in_we[v][p]) ga_tail_q[RW*v+SW*p+:SW] <= ga_in_slot[v][p];
      end
    end
  end

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_out
      assign ga_tail_cnt[3*gv+:3] = ga_cnt_q[gv];
      assign ga_tail_cnt_next[3*gv+:3] = ga_sum[gv][2:0];
      assign ga_done[gv] = ga_sum[gv][3];
    end
  endgenerate

  assign ga_tail_row = ga_tail_q;
  assign ga_done_row = ga_done_r;

endmodule
