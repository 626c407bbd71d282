// Receive buffer tail rows

module tbl_rxbuf_gather (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire up_valid,
    input wire [7:0] up_slot_valid,
    input wire [23:0] up_slot_vc,
    input wire [1023:0] up_slots,
    input wire ga_abort,
    input wire [2:0] ga_abort_vc,
    input wire [2:0] ga_abort_cnt,
    input wire ga_restore,
    input wire [1023:0] ga_restore_row,
    output wire [8*1024-1:0] ga_tail_row,
    output wire [8*3-1:0] ga_tail_cnt,
    output wire [8*3-1:0] ga_tail_cnt_next,
    output wire [8*5-1:0] ga_tail_sum,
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

  // Match each slot to its VC
  reg [NS-1:0] ga_slot_on;
  reg [NV*NS-1:0] ga_match;

  always @* begin
    for (k = 0; k < NS; k = k + 1) begin
      ga_slot_on[k] = up_valid && up_slot_valid[k];
    end
    for (v = 0; v < NV; v = v + 1) begin
      for (k = 0; k < NS; k = k + 1) begin
        ga_match[NS*v+k] = ga_slot_on[k] && (up_slot_vc[3*k+:3] == v[2:0]);
      end
    end
  end

  // Take the tail of an aborted message back to where the message started.
  // When the row that holds its start has already been queued, the slots
  // ahead of the start come back from that row.
  reg [2:0] ga_base[0:NV-1];
  reg [NV-1:0] ga_back;

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      ga_back[v] = ga_abort && (ga_abort_vc == v[2:0]);
      ga_base[v] = ga_back[v] ? ga_abort_cnt : ga_cnt_q[v];
    end
  end

  // Count the earlier slots of each slot's VC, each count on its own, and the
  // place each tail position expects, from registers. A slot goes to the
  // position whose expected count it has, so no slot waits for the places of
  // the slots before it.
  reg [2:0] ga_before[0:NV-1][0:NS-1];
  reg [2:0] ga_want  [0:NV-1][0:NS-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      for (k = 0; k < NS; k = k + 1) begin
        ga_before[v][k] = 3'd0;
        for (j = 0; j < k; j = j + 1) ga_before[v][k] = ga_before[v][k] + {2'd0, ga_match[NS*v+j]};
        ga_want[v][k] = k[2:0] - ga_base[v];
      end
    end
  end

  // Steer each slot to its place in the tail row of its VC. A place gets at
  // most one slot per beat, because a VC receives at most 8 slots.
  reg [NS-1:0] ga_in_sel [0:NV-1] [0:NS-1];
  reg [SW-1:0] ga_in_slot[0:NV-1] [0:NS-1];
  reg [NS-1:0] ga_in_we  [0:NV-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      for (p = 0; p < NS; p = p + 1) begin
        ga_in_slot[v][p] = {SW{1'b0}};
        for (j = 0; j < NS; j = j + 1) begin
          ga_in_sel[v][p][j] = ga_match[NS*v+j] && (ga_before[v][j] == ga_want[v][p]);
          ga_in_slot[v][p]   = ga_in_slot[v][p] | (up_slots[SW*j+:SW] & {SW{ga_in_sel[v][p][j]}});
        end
        ga_in_we[v][p] = |ga_in_sel[v][p];
      end
    end
  end

  // Count each VC's slots as a tree, because the row completion feeds the
  // row-write queue late in the cycle
  reg [1:0] ga_pair [0:NV-1] [0:3];
  reg [3:0] ga_total[0:NV-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      for (j = 0; j < 4; j = j + 1)
      ga_pair[v][j] = {1'b0, ga_match[NS*v+2*j]} + {1'b0, ga_match[NS*v+2*j+1]};
      ga_total[v] = ({2'd0, ga_pair[v][0]} + {2'd0, ga_pair[v][1]}) +
          ({2'd0, ga_pair[v][2]} + {2'd0, ga_pair[v][3]});
    end
  end

  // Build the completed rows from old and new slots
  reg [4:0] ga_sum[0:NV-1];
  reg [NV*RW-1:0] ga_done_r;

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      ga_sum[v] = {2'd0, ga_base[v]} + {1'b0, ga_total[v]};
      for (p = 0; p < NS; p = p + 1) begin
        if (p[2:0] >= ga_base[v]) ga_done_r[RW*v+SW*p+:SW] = ga_in_slot[v][p];
        else if (ga_back[v] && ga_restore) ga_done_r[RW*v+SW*p+:SW] = ga_restore_row[SW*p+:SW];
        else ga_done_r[RW*v+SW*p+:SW] = ga_tail_q[RW*v+SW*p+:SW];
      end
    end
  end

  // Register the completed rows every cycle for the row-write queue
  reg [NV*RW-1:0] ga_done_row_q;

  always @(posedge clk) begin
    ga_done_row_q <= ga_done_r;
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
        else if (ga_back[v] && ga_restore && p[2:0] < ga_abort_cnt)
          ga_tail_q[RW*v+SW*p+:SW] <= ga_restore_row[SW*p+:SW];
      end
    end
  end

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_out
      assign ga_tail_cnt[3*gv+:3] = ga_cnt_q[gv];
      assign ga_tail_cnt_next[3*gv+:3] = ga_sum[gv][2:0];
      assign ga_tail_sum[5*gv+:5] = ga_sum[gv];
      assign ga_done[gv] = ga_sum[gv][3];
    end
  endgenerate

  assign ga_tail_row = ga_tail_q;
  assign ga_done_row = ga_done_row_q;

endmodule
