// Receive buffer pool occupancy

module tbl_rxbuf_occ (
    clk,
    rst_n,
    lc_flush,
    up_valid,
    up_slot_valid,
    up_slot_vc,
    up_slot_pool,
    cn_free_valid,
    cn_free_vc,
    cn_free_pool,
    cn_free_cnt,
    oc_occ,
    oc_shared,
    ev_overflow
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sizes, reduced only for the formal proofs
  parameter integer NCONS = 2;
  parameter integer NUM_VC = TBL_NUM_VC;
  parameter integer CNT_W = TBL_CNT_W;
  parameter integer RES_SLOTS = TBL_RES_SLOTS;
  parameter integer SHARED_SLOTS = TBL_SHARED_SLOTS;

  localparam integer NS = TBL_BEAT_SLOTS;
  localparam integer NI = 2 * NUM_VC;
  localparam integer CW = CNT_W;
  localparam integer VW = (NUM_VC > 1) ? $clog2(NUM_VC) : 1;
  localparam integer IW = VW + 1;
  localparam integer OUT_W = (CW < 8) ? CW : 8;
  localparam [CW-1:0] RES_SIZE = RES_SLOTS[CW-1:0];
  localparam [CW:0] SHARED_SIZE = SHARED_SLOTS[CW:0];

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire up_valid;
  input wire [7:0] up_slot_valid;
  input wire [23:0] up_slot_vc;
  input wire [7:0] up_slot_pool;
  input wire [NCONS-1:0] cn_free_valid;
  input wire [NCONS*3-1:0] cn_free_vc;
  input wire [NCONS-1:0] cn_free_pool;
  input wire [NCONS*5-1:0] cn_free_cnt;
  output wire [NI*CW-1:0] oc_occ;
  output wire [CW:0] oc_shared;
  output wire ev_overflow;

  integer i;
  integer k;
  integer g;

  // Register the inputs, so that the sums below start from flops
  reg oc_up_valid_q;
  reg [NS-1:0] oc_slot_valid_q;
  reg [3*NS-1:0] oc_slot_vc_q;
  reg [NS-1:0] oc_slot_pool_q;
  reg [NCONS-1:0] oc_free_valid_q;
  reg [NCONS*3-1:0] oc_free_vc_q;
  reg [NCONS-1:0] oc_free_pool_q;
  reg [NCONS*5-1:0] oc_free_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oc_up_valid_q   <= 1'b0;
      oc_free_valid_q <= {NCONS{1'b0}};
    end else if (lc_flush) begin
      oc_up_valid_q   <= 1'b0;
      oc_free_valid_q <= {NCONS{1'b0}};
    end else begin
      oc_up_valid_q   <= up_valid;
      oc_free_valid_q <= cn_free_valid;
    end
  end

  always @(posedge clk) begin
    oc_slot_valid_q <= up_slot_valid;
    oc_slot_vc_q <= up_slot_vc;
    oc_slot_pool_q <= up_slot_pool;
    oc_free_vc_q <= cn_free_vc;
    oc_free_pool_q <= cn_free_pool;
    oc_free_cnt_q <= cn_free_cnt;
  end

  // Count the beat's slots and the freed slots per (VC, pool). Each count
  // is summed in a binary tree in heap order (node n adds nodes 2n+1 and
  // 2n+2) to keep the sum over eight groups shallow.
  localparam integer IN_NODES = 2 * NS - 1;
  localparam integer OUT_NODES = 2 * NCONS - 1;

  reg [3:0] oc_in_tree[0:NI][0:IN_NODES-1];
  reg [OUT_W-1:0] oc_out_tree[0:NI][0:OUT_NODES-1];
  reg [3:0] oc_in[0:NI-1];
  reg [OUT_W-1:0] oc_out[0:NI-1];
  reg [3:0] oc_in_sh;
  reg [OUT_W-1:0] oc_out_sh;
  integer n;

  always @* begin
    for (i = 0; i <= NI; i = i + 1) begin
      for (k = 0; k < NS; k = k + 1) begin
        if (i == NI)
          oc_in_tree[i][NS-1+k] = {3'd0, oc_up_valid_q && oc_slot_valid_q[k] && oc_slot_pool_q[k]};
        else
          oc_in_tree[i][NS-1+k] = {
            3'd0,
            oc_up_valid_q && oc_slot_valid_q[k] &&
                                   ({oc_slot_vc_q[3*k+:VW], oc_slot_pool_q[k]} == i[IW-1:0])
          };
      end
      for (n = NS - 2; n >= 0; n = n - 1)
      oc_in_tree[i][n] = oc_in_tree[i][2*n+1] + oc_in_tree[i][2*n+2];

      for (g = 0; g < NCONS; g = g + 1) begin
        if (i == NI)
          oc_out_tree[i][NCONS-1+g] = (oc_free_valid_q[g] && oc_free_pool_q[g]) ?
                                                 {{(OUT_W - 5) {1'b0}}, oc_free_cnt_q[5*g+:5]} :
                                                 {OUT_W{1'b0}};
        else
          oc_out_tree[i][NCONS-1+g] = (oc_free_valid_q[g] &&
                                       ({oc_free_vc_q[3*g+:VW], oc_free_pool_q[g]} == i[IW-1:0])) ?
                                      {{(OUT_W - 5) {1'b0}}, oc_free_cnt_q[5*g+:5]} :
                                      {OUT_W{1'b0}};
      end
      for (n = NCONS - 2; n >= 0; n = n - 1)
      oc_out_tree[i][n] = oc_out_tree[i][2*n+1] + oc_out_tree[i][2*n+2];
    end
    for (i = 0; i < NI; i = i + 1) begin
      oc_in[i]  = oc_in_tree[i][0];
      oc_out[i] = oc_out_tree[i][0];
    end
    oc_in_sh  = oc_in_tree[NI][0];
    oc_out_sh = oc_out_tree[NI][0];
  end

  // Register the counts
  reg [3:0] oc_in_q[0:NI-1];
  reg [OUT_W-1:0] oc_out_q[0:NI-1];
  reg [3:0] oc_in_sh_q;
  reg [OUT_W-1:0] oc_out_sh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NI; i = i + 1) begin
        oc_in_q[i]  <= 4'd0;
        oc_out_q[i] <= {OUT_W{1'b0}};
      end
      oc_in_sh_q  <= 4'd0;
      oc_out_sh_q <= {OUT_W{1'b0}};
    end else if (lc_flush) begin
      for (i = 0; i < NI; i = i + 1) begin
        oc_in_q[i]  <= 4'd0;
        oc_out_q[i] <= {OUT_W{1'b0}};
      end
      oc_in_sh_q  <= 4'd0;
      oc_out_sh_q <= {OUT_W{1'b0}};
    end else begin
      for (i = 0; i < NI; i = i + 1) begin
        oc_in_q[i]  <= oc_in[i];
        oc_out_q[i] <= oc_out[i];
      end
      oc_in_sh_q  <= oc_in_sh;
      oc_out_sh_q <= oc_out_sh;
    end
  end

  // Apply them and compare with the pool sizes
  reg [CW-1:0] oc_occ_q[0:NI-1];
  reg [CW:0] oc_sh_q;
  reg [CW-1:0] oc_occ_n[0:NI-1];
  reg [CW:0] oc_sh_n;
  reg oc_over_n;
  reg oc_over_q;

  always @* begin
    oc_over_n = 1'b0;
    for (i = 0; i < NI; i = i + 1) begin
      oc_occ_n[i] = oc_occ_q[i] + {{(CW - 4) {1'b0}}, oc_in_q[i]} - {{(CW - OUT_W) {1'b0}}, oc_out_q[i]};
      if ((i % 2) == TBL_POOL_RES && oc_in_q[i] != 4'd0 && oc_occ_n[i] > RES_SIZE) oc_over_n = 1'b1;
    end
    oc_sh_n = oc_sh_q + {{(CW - 3) {1'b0}}, oc_in_sh_q} - {{(CW + 1 - OUT_W) {1'b0}}, oc_out_sh_q};
    if (oc_in_sh_q != 4'd0 && oc_sh_n > SHARED_SIZE) oc_over_n = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NI; i = i + 1) oc_occ_q[i] <= {CW{1'b0}};
      oc_sh_q   <= {(CW + 1) {1'b0}};
      oc_over_q <= 1'b0;
    end else if (lc_flush) begin
      for (i = 0; i < NI; i = i + 1) oc_occ_q[i] <= {CW{1'b0}};
      oc_sh_q   <= {(CW + 1) {1'b0}};
      oc_over_q <= 1'b0;
    end else begin
      for (i = 0; i < NI; i = i + 1) oc_occ_q[i] <= oc_occ_n[i];
      oc_sh_q   <= oc_sh_n;
      oc_over_q <= oc_over_n;
    end
  end

  genvar gi;
  generate
    for (gi = 0; gi < NI; gi = gi + 1) begin : g_out
      assign oc_occ[CW*gi+:CW] = oc_occ_q[gi];
    end
  endgenerate

  assign oc_shared   = oc_sh_q;
  assign ev_overflow = oc_over_q;

endmodule
