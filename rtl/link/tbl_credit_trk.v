// Credit tracker

module tbl_credit_trk (
    clk,
    rst_n,
    lc_flush,
    rc_valid,
    rc_mask,
    rc_cnt,
    rc_sync_valid,
    rc_sync_cnt,
    rc_init_valid,
    rc_init_res,
    rc_init_shared,
    pk_debit_valid,
    pk_debit_vc,
    pk_debit_pool,
    pk_debit_cnt,
    trk_res_avail,
    trk_sh_used,
    trk_sh_avail,
    ev_sync
);

  `include "tbl_defs.vh"

  // Sizes, reduced only for the formal proofs
  parameter integer NUM_VC = TBL_NUM_VC;
  parameter integer CNT_W = TBL_CNT_W;
  parameter integer DELTA_W = TBL_DELTA_W;

  localparam integer NIDX = 2 * NUM_VC;
  localparam integer CW = CNT_W;
  localparam integer DW = DELTA_W;
  localparam integer SUM_W = CW + 3;
  localparam integer VW = (NUM_VC > 1) ? $clog2(NUM_VC) : 1;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire rc_valid;
  input wire [NIDX-1:0] rc_mask;
  input wire [NIDX*DW-1:0] rc_cnt;
  input wire rc_sync_valid;
  input wire [NIDX*CW-1:0] rc_sync_cnt;
  input wire rc_init_valid;
  input wire [NUM_VC*CW-1:0] rc_init_res;
  input wire [CW-1:0] rc_init_shared;
  input wire [1:0] pk_debit_valid;
  input wire [5:0] pk_debit_vc;
  input wire [1:0] pk_debit_pool;
  input wire [9:0] pk_debit_cnt;
  output wire [NUM_VC*CW-1:0] trk_res_avail;
  output wire [NUM_VC*CW-1:0] trk_sh_used;
  output wire [CW-1:0] trk_sh_avail;
  output wire ev_sync;

  integer i;
  integer k;

  // Hold one flit's credit information
  reg tk_delta_valid_s1;
  reg tk_sync_valid_s1;
  reg [NIDX-1:0] tk_mask_s1;
  reg [NIDX*DW-1:0] tk_cnt_s1;
  reg [NIDX*CW-1:0] tk_sync_s1;

  // Count returned and outstanding slots per index
  reg [CW-1:0] tk_returned_q[0:NIDX-1];
  reg [CW-1:0] tk_outstanding_q[0:NIDX-1];

  // Hold pool sizes from the peer's init flit
  reg [CW-1:0] tk_res_size_q[0:NUM_VC-1];
  reg [CW-1:0] tk_sh_size_q;

  // Keep shared pool use as a running count
  reg [SUM_W-1:0] tk_sh_total_q;
  reg [CW-1:0] tk_sh_ret_s2[0:NUM_VC-1];
  reg [SUM_W-1:0] tk_sh_ret_sum_s3;

  // Hold outputs
  reg [CW-1:0] tk_res_avail_q[0:NUM_VC-1];
  reg [CW-1:0] tk_sh_avail_q;
  reg tk_ev_sync_q;

  // Decode debits per index
  reg [5:0] tk_debit[0:NIDX-1];
  reg [SUM_W-1:0] tk_sh_debit;
  always @(*) begin
    tk_sh_debit = {SUM_W{1'b0}};
    for (i = 0; i < NIDX; i = i + 1) begin
      tk_debit[i] = 6'd0;
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (pk_debit_valid[k]) begin
        tk_debit[{
          pk_debit_vc[3*k+:VW], pk_debit_pool[k]
        }] = tk_debit[{pk_debit_vc[3*k+:VW], pk_debit_pool[k]}] + {1'b0, pk_debit_cnt[5*k+:5]};
        if (pk_debit_pool[k]) begin
          tk_sh_debit = tk_sh_debit + {{(SUM_W - 5) {1'b0}}, pk_debit_cnt[5*k+:5]};
        end
      end
    end
  end

  // Compute returns from deltas or an accepted sync value
  reg [CW-1:0] tk_return[0:NIDX-1];
  reg [NIDX-1:0] tk_reject;
  reg [CW-1:0] tk_sync_gap;
  always @(*) begin
    for (i = 0; i < NIDX; i = i + 1) begin
      tk_return[i] = {CW{1'b0}};
      tk_reject[i] = 1'b0;
      tk_sync_gap  = tk_sync_s1[CW*i+:CW] - tk_returned_q[i];
      if (tk_sync_valid_s1) begin
        if (tk_sync_gap <= tk_outstanding_q[i]) begin
          tk_return[i] = tk_sync_gap;
        end else begin
          tk_reject[i] = 1'b1;
        end
      end else if (tk_delta_valid_s1 && tk_mask_s1[i]) begin
        tk_return[i] = {{(CW - DW) {1'b0}}, tk_cnt_s1[DW*i+:DW]};
      end
    end
  end

  // Compute next outstanding counts
  reg [CW-1:0] tk_outstanding_next[0:NIDX-1];
  always @(*) begin
    for (i = 0; i < NIDX; i = i + 1) begin
      tk_outstanding_next[i] = tk_outstanding_q[i] + {{(CW - 6) {1'b0}}, tk_debit[i]} - tk_return[i];
    end
  end

  // Register credit information
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_delta_valid_s1 <= 1'b0;
      tk_sync_valid_s1 <= 1'b0;
      tk_mask_s1 <= {NIDX{1'b0}};
    end else begin
      tk_delta_valid_s1 <= rc_valid && !lc_flush;
      tk_sync_valid_s1 <= rc_sync_valid && !lc_flush;
      tk_mask_s1 <= rc_mask;
    end
  end

  always @(posedge clk) begin
    tk_cnt_s1  <= rc_cnt;
    tk_sync_s1 <= rc_sync_cnt;
  end

  // Update counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NIDX; i = i + 1) begin
        tk_returned_q[i] <= {CW{1'b0}};
        tk_outstanding_q[i] <= {CW{1'b0}};
      end
    end else if (lc_flush) begin
      for (i = 0; i < NIDX; i = i + 1) begin
        tk_returned_q[i] <= {CW{1'b0}};
        tk_outstanding_q[i] <= {CW{1'b0}};
      end
    end else begin
      for (i = 0; i < NIDX; i = i + 1) begin
        tk_returned_q[i] <= tk_returned_q[i] + tk_return[i];
        tk_outstanding_q[i] <= tk_outstanding_next[i];
      end
    end
  end

  // Latch sizes from the peer's init flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        tk_res_size_q[i] <= {CW{1'b0}};
      end
      tk_sh_size_q <= {CW{1'b0}};
    end else if (lc_flush) begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        tk_res_size_q[i] <= {CW{1'b0}};
      end
      tk_sh_size_q <= {CW{1'b0}};
    end else if (rc_init_valid) begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        tk_res_size_q[i] <= rc_init_res[CW*i+:CW];
      end
      tk_sh_size_q <= rc_init_shared;
    end
  end

  // Sum shared returns over two stages. The running count then lags the
  // per-VC counts by two cycles on returns only, which errs on the safe side.
  reg [SUM_W-1:0] tk_sh_ret_sum;
  always @(*) begin
    tk_sh_ret_sum = {SUM_W{1'b0}};
    for (i = 0; i < NUM_VC; i = i + 1) begin
      tk_sh_ret_sum = tk_sh_ret_sum + {{(SUM_W - CW) {1'b0}}, tk_sh_ret_s2[i]};
    end
  end

  wire [SUM_W-1:0] tk_sh_total_next = tk_sh_total_q + tk_sh_debit - tk_sh_ret_sum_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        tk_sh_ret_s2[i] <= {CW{1'b0}};
      end
      tk_sh_ret_sum_s3 <= {SUM_W{1'b0}};
      tk_sh_total_q <= {SUM_W{1'b0}};
    end else if (lc_flush) begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        tk_sh_ret_s2[i] <= {CW{1'b0}};
      end
      tk_sh_ret_sum_s3 <= {SUM_W{1'b0}};
      tk_sh_total_q <= {SUM_W{1'b0}};
    end else begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        tk_sh_ret_s2[i] <= tk_return[2*i+1];
      end
      tk_sh_ret_sum_s3 <= tk_sh_ret_sum;
      tk_sh_total_q <= tk_sh_total_next;
    end
  end

  // Form the reserved view from the registered outstanding count and this cycle's
  // debits. Returns reach it one cycle after the outstanding count, which keeps the
  // sync compare off this path and errs on the safe side like the shared count.
  // The room left is worked out from registers while the debits are decoded, so each
  // late debit count passes one subtraction only.
  reg [CW-1:0] tk_res_room[0:NUM_VC-1];
  reg [CW-1:0] tk_res_take[0:NUM_VC-1][0:1];
  reg [CW-1:0] tk_res_avail_n[0:NUM_VC-1];
  always @(*) begin
    for (i = 0; i < NUM_VC; i = i + 1) begin
      tk_res_room[i] = tk_res_size_q[i] - tk_outstanding_q[2*i];
      for (k = 0; k < 2; k = k + 1) begin
        tk_res_take[i][k] = (pk_debit_valid[k] && !pk_debit_pool[k] &&
            (pk_debit_vc[3*k+:VW] == i[VW-1:0])) ? {{(CW - 5) {1'b0}}, pk_debit_cnt[5*k+:5]} :
            {CW{1'b0}};
      end
      tk_res_avail_n[i] = tk_res_room[i] - tk_res_take[i][0] - tk_res_take[i][1];
    end
  end

  // Work out the shared room the same way
  wire [CW-1:0] tk_sh_room = tk_sh_size_q - tk_sh_total_q[CW-1:0] + tk_sh_ret_sum_s3[CW-1:0];
  wire [CW-1:0] tk_sh_avail_n = tk_sh_room - tk_sh_debit[CW-1:0];

  // Register outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        tk_res_avail_q[i] <= {CW{1'b0}};
      end
      tk_sh_avail_q <= {CW{1'b0}};
      tk_ev_sync_q  <= 1'b0;
    end else if (lc_flush) begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        tk_res_avail_q[i] <= {CW{1'b0}};
      end
      tk_sh_avail_q <= {CW{1'b0}};
      tk_ev_sync_q  <= 1'b0;
    end else begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        tk_res_avail_q[i] <= tk_res_avail_n[i];
      end
      tk_sh_avail_q <= tk_sh_avail_n;
      tk_ev_sync_q  <= |tk_reject;
    end
  end

  genvar gv;
  generate
    for (gv = 0; gv < NUM_VC; gv = gv + 1) begin : g_out
      assign trk_res_avail[CW*gv+:CW] = tk_res_avail_q[gv];
      assign trk_sh_used[CW*gv+:CW]   = tk_outstanding_q[2*gv+1];
    end
  endgenerate

  assign trk_sh_avail = tk_sh_avail_q;
  assign ev_sync = tk_ev_sync_q;

endmodule
