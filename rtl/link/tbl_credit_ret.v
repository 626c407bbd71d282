// Credit return

module tbl_credit_ret (
    clk,
    rst_n,
    lc_flush,
    cn_free_valid,
    cn_free_vc,
    cn_free_pool,
    cn_free_cnt,
    cfg_credit_thresh,
    cfg_credit_timer,
    cfg_sync_interval,
    cm_draw_valid,
    cm_draw_type,
    cr_slot0_cu,
    cr_credit_due,
    cr_credit_payload,
    cr_sync_due,
    cr_sync_cnt
);

  `include "tbl_defs.vh"

  // Sizes, reduced only for the formal proofs
  parameter integer NCONS = 2;
  parameter integer NUM_VC = TBL_NUM_VC;
  parameter integer CNT_W = TBL_CNT_W;
  parameter integer DELTA_W = TBL_DELTA_W;

  localparam integer NIDX = 2 * NUM_VC;
  localparam integer CW = CNT_W;
  localparam integer DW = DELTA_W;
  localparam integer FREE_W = (CW < 8) ? CW : 8;
  localparam integer AGE_W = 8;
  localparam integer SLOT0_FIELDS = 2;
  localparam integer VW = (NUM_VC > 1) ? $clog2(NUM_VC) : 1;
  localparam integer IW = VW + 1;
  localparam integer THRESH_W = (CW > 8) ? CW : 8;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire [NCONS-1:0] cn_free_valid;
  input wire [NCONS*3-1:0] cn_free_vc;
  input wire [NCONS-1:0] cn_free_pool;
  input wire [NCONS*5-1:0] cn_free_cnt;
  input wire [7:0] cfg_credit_thresh;
  input wire [7:0] cfg_credit_timer;
  input wire [15:0] cfg_sync_interval;
  input wire cm_draw_valid;
  input wire [2:0] cm_draw_type;
  output wire [25:0] cr_slot0_cu;
  output wire cr_credit_due;
  output wire [NIDX*DW-1:0] cr_credit_payload;
  output wire cr_sync_due;
  output wire [NIDX*CW-1:0] cr_sync_cnt;

  integer i;
  integer j;
  integer k;

  // Hold frees per index
  reg [FREE_W-1:0] cr_free_s1[0:NIDX-1];

  // Count freed and pending slots (pending is freed minus reported)
  reg [CW-1:0] cr_freed_q[0:NIDX-1];
  reg [CW-1:0] cr_pending_q[0:NIDX-1];

  // Track ages, due indices and picks
  reg [AGE_W-1:0] cr_age_q[0:NIDX-1];
  reg [NIDX-1:0] cr_due_q;
  reg [NIDX-1:0] cr_first_q;
  reg [NIDX-1:0] cr_second_q;
  reg [15:0] cr_flits_q;

  // Hold outputs
  reg [TBL_CU_W-1:0] cr_cu_q[0:SLOT0_FIELDS-1];
  reg [DW-1:0] cr_payload_q[0:NIDX-1];
  reg cr_credit_due_q;
  reg cr_sync_due_q;

  // Decode draws
  wire cr_draw_slot0 = cm_draw_valid && (cm_draw_type == TBL_FT_DATA || cm_draw_type == TBL_FT_IDLE);
  wire cr_draw_credit = cm_draw_valid && (cm_draw_type == TBL_FT_CREDIT);
  wire cr_draw_sync = cm_draw_valid && (cm_draw_type == TBL_FT_SYNC);
  wire cr_draw_counted = cr_draw_slot0 || cr_draw_credit;

  // Sum frees per index
  reg [FREE_W-1:0] cr_free_sum[0:NIDX-1];
  always @(*) begin
    for (i = 0; i < NIDX; i = i + 1) begin
      cr_free_sum[i] = {FREE_W{1'b0}};
    end
    for (k = 0; k < NCONS; k = k + 1) begin
      if (cn_free_valid[k]) begin
        cr_free_sum[{
          cn_free_vc[3*k+:VW], cn_free_pool[k]
        }] = cr_free_sum[{cn_free_vc[3*k+:VW], cn_free_pool[k]}] +
            {{(FREE_W - 5) {1'b0}}, cn_free_cnt[5*k+:5]};
      end
    end
  end

  // Find counts reported by this cycle's draw
  reg [DW-1:0] cr_report[0:NIDX-1];
  reg [NIDX-1:0] cr_reported;
  always @(*) begin
    for (i = 0; i < NIDX; i = i + 1) begin
      cr_report[i]   = {DW{1'b0}};
      cr_reported[i] = cr_draw_credit || cr_draw_sync;
      if (cr_draw_credit) begin
        cr_report[i] = cr_payload_q[i];
      end
    end
    if (cr_draw_slot0) begin
      for (k = 0; k < SLOT0_FIELDS; k = k + 1) begin
        if (cr_cu_q[k][TBL_CU_VALID]) begin
          cr_report[{
            cr_cu_q[k][TBL_CU_VC_LSB+:VW], cr_cu_q[k][TBL_CU_POOL]
          }] = cr_cu_q[k][TBL_CU_CNT_LSB+:DW];
          cr_reported[{cr_cu_q[k][TBL_CU_VC_LSB+:VW], cr_cu_q[k][TBL_CU_POOL]}] = 1'b1;
        end
      end
    end
  end

  // Register frees
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_free_s1[i] <= {FREE_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_free_s1[i] <= lc_flush ? {FREE_W{1'b0}} : cr_free_sum[i];
      end
    end
  end

  // Update freed and pending counts. A sync reports the freed counts
  // registered at its draw, so only this cycle's frees stay pending.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_freed_q[i]   <= {CW{1'b0}};
        cr_pending_q[i] <= {CW{1'b0}};
      end
    end else if (lc_flush) begin
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_freed_q[i]   <= {CW{1'b0}};
        cr_pending_q[i] <= {CW{1'b0}};
      end
    end else begin
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_freed_q[i] <= cr_freed_q[i] + {{(CW - FREE_W) {1'b0}}, cr_free_s1[i]};
        if (cr_draw_sync) begin
          cr_pending_q[i] <= {{(CW - FREE_W) {1'b0}}, cr_free_s1[i]};
        end else begin
          cr_pending_q[i] <= cr_pending_q[i] + {{(CW - FREE_W) {1'b0}}, cr_free_s1[i]} -
              {{(CW - DW) {1'b0}}, cr_report[i]};
        end
      end
    end
  end

  // Age pending indices and mark them due by threshold or timer
  reg [NIDX-1:0] cr_due;
  always @(*) begin
    for (i = 0; i < NIDX; i = i + 1) begin
      cr_due[i] = !cr_reported[i] && (cr_pending_q[i] != {CW{1'b0}}) &&
          (({{(THRESH_W - CW) {1'b0}}, cr_pending_q[i]} >=
            {{(THRESH_W - 8) {1'b0}}, cfg_credit_thresh}) ||
           (cr_age_q[i] >= cfg_credit_timer));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_age_q[i] <= {AGE_W{1'b0}};
      end
      cr_due_q <= {NIDX{1'b0}};
    end else if (lc_flush) begin
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_age_q[i] <= {AGE_W{1'b0}};
      end
      cr_due_q <= {NIDX{1'b0}};
    end else begin
      for (i = 0; i < NIDX; i = i + 1) begin
        if (cr_reported[i] || cr_pending_q[i] == {CW{1'b0}}) begin
          cr_age_q[i] <= {AGE_W{1'b0}};
        end else if (cr_age_q[i] != {AGE_W{1'b1}}) begin
          cr_age_q[i] <= cr_age_q[i] + 1'b1;
        end
      end
      cr_due_q <= cr_due;
    end
  end

  // Pick the two oldest due indices from registered ages. Index i loses
  // to index j when j is older, or as old and lower.
  reg [NIDX-1:0] cr_beats[0:NIDX-1];
  reg [NIDX-1:0] cr_cand;
  reg [NIDX-1:0] cr_first;
  reg [NIDX-1:0] cr_second;
  reg [NIDX-1:0] cr_lost_minus;
  always @(*) begin
    cr_cand = cr_due_q & ~cr_reported;
    for (i = 0; i < NIDX; i = i + 1) begin
      for (j = 0; j < NIDX; j = j + 1) begin
        if (j == i) begin
          cr_beats[i][j] = 1'b0;
        end else if (j < i) begin
          cr_beats[i][j] = cr_cand[j] && (cr_age_q[j] >= cr_age_q[i]);
        end else begin
          cr_beats[i][j] = cr_cand[j] && (cr_age_q[j] > cr_age_q[i]);
        end
      end
    end
    for (i = 0; i < NIDX; i = i + 1) begin
      cr_lost_minus = cr_beats[i] - 1'b1;
      cr_first[i] = cr_cand[i] && (cr_beats[i] == {NIDX{1'b0}});
      cr_second[i] = cr_cand[i] && (cr_beats[i] != {NIDX{1'b0}}) &&
          ((cr_beats[i] & cr_lost_minus) == {NIDX{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_first_q  <= {NIDX{1'b0}};
      cr_second_q <= {NIDX{1'b0}};
    end else if (lc_flush) begin
      cr_first_q  <= {NIDX{1'b0}};
      cr_second_q <= {NIDX{1'b0}};
    end else begin
      cr_first_q  <= cr_first;
      cr_second_q <= cr_second & ~cr_reported;
    end
  end

  // Encode the picks and build slot-0 fields from the pending counts
  reg [IW-1:0] cr_pick[0:SLOT0_FIELDS-1];
  reg [SLOT0_FIELDS-1:0] cr_pick_valid;
  reg [CW-1:0] cr_pick_pending;
  reg [TBL_CU_W-1:0] cr_cu_next[0:SLOT0_FIELDS-1];
  always @(*) begin
    for (k = 0; k < SLOT0_FIELDS; k = k + 1) begin
      cr_pick[k] = {IW{1'b0}};
      cr_pick_valid[k] = 1'b0;
    end
    for (i = 0; i < NIDX; i = i + 1) begin
      if (cr_first_q[i] && !cr_reported[i]) begin
        cr_pick[0] = cr_pick[0] | i[IW-1:0];
        cr_pick_valid[0] = 1'b1;
      end
      if (cr_second_q[i] && !cr_reported[i]) begin
        cr_pick[1] = cr_pick[1] | i[IW-1:0];
        cr_pick_valid[1] = 1'b1;
      end
    end
    for (k = 0; k < SLOT0_FIELDS; k = k + 1) begin
      cr_pick_pending = cr_pending_q[cr_pick[k]];
      cr_cu_next[k]   = {TBL_CU_W{1'b0}};
      if (cr_pick_valid[k] && cr_pick_pending != {CW{1'b0}}) begin
        cr_cu_next[k][TBL_CU_VALID] = 1'b1;
        cr_cu_next[k][TBL_CU_VC_LSB+:VW] = cr_pick[k][IW-1:1];
        cr_cu_next[k][TBL_CU_POOL] = cr_pick[k][0];
        cr_cu_next[k][TBL_CU_CNT_LSB+:DW] =
            (cr_pick_pending[CW-1:DW] != {(CW - DW) {1'b0}}) ? {DW{1'b1}} : cr_pick_pending[DW-1:0];
      end
    end
  end

  // Count due indices for the credit flit decision
  reg [4:0] cr_due_count;
  always @(*) begin
    cr_due_count = 5'd0;
    for (i = 0; i < NIDX; i = i + 1) begin
      cr_due_count = cr_due_count + {4'd0, cr_due_q[i]};
    end
  end

  // Count flits since the last sync
  wire [15:0] cr_flits_next = cr_draw_sync ? 16'd0 :
      (cr_draw_counted && cr_flits_q != 16'hFFFF) ? cr_flits_q + 16'd1 : cr_flits_q;

  // Register outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < SLOT0_FIELDS; k = k + 1) begin
        cr_cu_q[k] <= {TBL_CU_W{1'b0}};
      end
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_payload_q[i] <= {DW{1'b0}};
      end
      cr_credit_due_q <= 1'b0;
      cr_sync_due_q <= 1'b0;
      cr_flits_q <= 16'd0;
    end else if (lc_flush) begin
      for (k = 0; k < SLOT0_FIELDS; k = k + 1) begin
        cr_cu_q[k] <= {TBL_CU_W{1'b0}};
      end
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_payload_q[i] <= {DW{1'b0}};
      end
      cr_credit_due_q <= 1'b0;
      cr_sync_due_q <= 1'b0;
      cr_flits_q <= 16'd0;
    end else begin
      for (k = 0; k < SLOT0_FIELDS; k = k + 1) begin
        cr_cu_q[k] <= cr_cu_next[k];
      end
      for (i = 0; i < NIDX; i = i + 1) begin
        cr_payload_q[i] <= (cr_pending_q[i][CW-1:DW] != {(CW - DW) {1'b0}}) ?
            {DW{1'b1}} : cr_pending_q[i][DW-1:0];
      end
      cr_credit_due_q <= cr_due_count > 5'd4;
      cr_sync_due_q <= cr_flits_next >= cfg_sync_interval;
      cr_flits_q <= cr_flits_next;
    end
  end

  genvar gv;
  generate
    for (gv = 0; gv < NIDX; gv = gv + 1) begin : g_out
      assign cr_credit_payload[DW*gv+:DW] = cr_payload_q[gv];
      assign cr_sync_cnt[CW*gv+:CW] = cr_freed_q[gv];
    end
  endgenerate

  assign cr_slot0_cu   = {cr_cu_q[1], cr_cu_q[0]};
  assign cr_credit_due = cr_credit_due_q;
  assign cr_sync_due   = cr_sync_due_q;

endmodule
