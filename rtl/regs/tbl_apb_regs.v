// APB register file

module tbl_apb_regs (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,
    output wire irq,
    output wire [63:0] cfg_vc_weight,
    output wire [31:0] cfg_port_weight,
    output wire [103:0] cfg_vc_cap,
    output wire [35:0] cfg_class_limit,
    output wire [7:0] cfg_credit_thresh,
    output wire [7:0] cfg_credit_timer,
    output wire [15:0] cfg_sync_interval,
    output wire [15:0] cfg_replay_timeout,
    output wire [7:0] cfg_retry_limit,
    output wire [15:0] cfg_init_quiet,
    output wire [7:0] cfg_die_id,
    output wire cfg_restart,
    input wire st_up,
    input wire st_initializing,
    input wire st_failed,
    input wire ev_crc,
    input wire ev_seq,
    input wire ev_replay,
    input wire ev_timeout,
    input wire ev_sync,
    input wire ev_protocol,
    input wire ev_link_fail,
    input wire ev_peer_reset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  `include "tbl_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_CNT = 6;

  reg rg_ready_q;
  reg rg_restart_q;
  reg [7:0] rg_die_id_q;
  reg [TBL_NUM_IRQ-1:0] rg_irq_status_q;
  reg [TBL_NUM_IRQ-1:0] rg_irq_enable_q;
  reg rg_up_q;
  reg [31:0] rg_vc_weight_lo_q;
  reg [31:0] rg_vc_weight_hi_q;
  reg [31:0] rg_port_weight_q;
  reg [12:0] rg_vc_cap_q[0:TBL_NUM_VC-1];
  reg [8:0] rg_class_limit_q[0:TBL_NUM_CLASS-1];
  reg [7:0] rg_credit_thresh_q;
  reg [7:0] rg_credit_timer_q;
  reg [15:0] rg_sync_interval_q;
  reg [15:0] rg_replay_timeout_q;
  reg [7:0] rg_retry_limit_q;
  reg [15:0] rg_init_quiet_q;
  reg [31:0] rg_cnt_q[0:NUM_CNT-1];
  reg [31:0] rg_rdata_q;
  reg [31:0] rg_wbase_q;
  reg rg_err_q;

  // Ignore pprot, every access is treated alike
  /* verilator lint_off UNUSEDSIGNAL */
  wire rg_unused = &{1'b0, pprot};
  /* verilator lint_on UNUSEDSIGNAL */

  // Expand byte enables
  wire [31:0] rg_wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Decode the address
  wire rg_dec_id = (paddr == TBL_REG_ID);
  wire rg_dec_ctrl = (paddr == TBL_REG_LINK_CTRL);
  wire rg_dec_status = (paddr == TBL_REG_LINK_STATUS);
  wire rg_dec_die = (paddr == TBL_REG_DIE_ID);
  wire rg_dec_irq_st = (paddr == TBL_REG_IRQ_STATUS);
  wire rg_dec_irq_en = (paddr == TBL_REG_IRQ_ENABLE);
  wire rg_dec_vcw_lo = (paddr == TBL_REG_VC_WEIGHT_LO);
  wire rg_dec_vcw_hi = (paddr == TBL_REG_VC_WEIGHT_HI);
  wire rg_dec_portw = (paddr == TBL_REG_PORT_WEIGHT);
  wire rg_dec_cap = (paddr[11:5] == TBL_REG_VC_CAP0[11:5]) && (paddr[1:0] == 2'b00);
  wire rg_dec_limit = (paddr[11:4] == TBL_REG_CLASS_LIMIT0[11:4]) && (paddr[1:0] == 2'b00);
  wire rg_dec_credit = (paddr == TBL_REG_CREDIT_CFG);
  wire rg_dec_sync = (paddr == TBL_REG_SYNC_INTERVAL);
  wire rg_dec_replay = (paddr == TBL_REG_REPLAY_TIMEOUT);
  wire rg_dec_retry = (paddr == TBL_REG_RETRY_LIMIT);
  wire rg_dec_quiet = (paddr == TBL_REG_INIT_QUIET);
  wire rg_dec_cnt = (paddr[11:5] == TBL_REG_CNT_CRC[11:5]) && (paddr[4:2] < NUM_CNT[2:0]) &&
      (paddr[1:0] == 2'b00);
  wire [2:0] rg_dec_idx = paddr[4:2];

  wire rg_mapped = rg_dec_id | rg_dec_ctrl | rg_dec_status | rg_dec_die | rg_dec_irq_st |
      rg_dec_irq_en | rg_dec_vcw_lo | rg_dec_vcw_hi | rg_dec_portw | rg_dec_cap | rg_dec_limit |
      rg_dec_credit | rg_dec_sync | rg_dec_replay | rg_dec_retry | rg_dec_quiet | rg_dec_cnt;

  // Detect the setup phase
  wire rg_setup = psel & ~penable;

  // Register the write selects in the setup phase
  // Writes in the access phase use only these flops, because the decode of paddr
  // after its input delay leaves too little of the cycle for a counter clear.
  reg [14:0] rg_sel_q;
  reg [2:0] rg_idx_q;
  reg rg_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_sel_q   <= 15'd0;
      rg_idx_q   <= 3'd0;
      rg_write_q <= 1'b0;
    end else begin
      rg_write_q <= rg_setup & pwrite & rg_mapped;
      if (rg_setup) begin
        rg_sel_q <= {
          rg_dec_ctrl,
          rg_dec_die,
          rg_dec_irq_st,
          rg_dec_irq_en,
          rg_dec_vcw_lo,
          rg_dec_vcw_hi,
          rg_dec_portw,
          rg_dec_cap,
          rg_dec_limit,
          rg_dec_credit,
          rg_dec_sync,
          rg_dec_replay,
          rg_dec_retry,
          rg_dec_quiet,
          rg_dec_cnt
        };
        rg_idx_q <= rg_dec_idx;
      end
    end
  end

  // Split the write selects
  wire rg_hit_ctrl;
  wire rg_hit_die;
  wire rg_hit_irq_st;
  wire rg_hit_irq_en;
  wire rg_hit_vcw_lo;
  wire rg_hit_vcw_hi;
  wire rg_hit_portw;
  wire rg_hit_cap;
  wire rg_hit_limit;
  wire rg_hit_credit;
  wire rg_hit_sync;
  wire rg_hit_replay;
  wire rg_hit_retry;
  wire rg_hit_quiet;
  wire rg_hit_cnt;
  assign {
    rg_hit_ctrl,
    rg_hit_die,
    rg_hit_irq_st,
    rg_hit_irq_en,
    rg_hit_vcw_lo,
    rg_hit_vcw_hi,
    rg_hit_portw,
    rg_hit_cap,
    rg_hit_limit,
    rg_hit_credit,
    rg_hit_sync,
    rg_hit_replay,
    rg_hit_retry,
    rg_hit_quiet,
    rg_hit_cnt
  } = rg_sel_q;
  wire [2:0] rg_cap_idx = rg_idx_q;
  wire [1:0] rg_limit_idx = rg_idx_q[1:0];
  wire [2:0] rg_cnt_idx = rg_idx_q;

  // Write in the cycle after a write setup
  // APB always follows a setup with its access phase, and pready is never low,
  // so the write needs neither psel nor penable, whose fanout would be on the
  // counter paths.
  wire rg_wr = rg_write_q;

  // Read counters that exist
  reg [31:0] rg_cnt_rd;
  integer n;
  always @* begin
    rg_cnt_rd = 32'd0;
    for (n = 0; n < NUM_CNT; n = n + 1) begin
      if (rg_dec_idx == n[2:0]) rg_cnt_rd = rg_cnt_q[n];
    end
  end

  // Select read data
  reg [31:0] rg_rmux;
  always @* begin
    rg_rmux = 32'd0;
    case (1'b1)
      rg_dec_id: rg_rmux = TBL_ID_VALUE;
      rg_dec_status: rg_rmux = {29'd0, st_failed, st_initializing, st_up};
      rg_dec_die: rg_rmux = {24'd0, rg_die_id_q};
      rg_dec_irq_st: rg_rmux = {{(32 - TBL_NUM_IRQ) {1'b0}}, rg_irq_status_q};
      rg_dec_irq_en: rg_rmux = {{(32 - TBL_NUM_IRQ) {1'b0}}, rg_irq_enable_q};
      rg_dec_vcw_lo: rg_rmux = rg_vc_weight_lo_q;
      rg_dec_vcw_hi: rg_rmux = rg_vc_weight_hi_q;
      rg_dec_portw: rg_rmux = rg_port_weight_q;
      rg_dec_cap: rg_rmux = {19'd0, rg_vc_cap_q[rg_dec_idx]};
      rg_dec_limit: rg_rmux = {23'd0, rg_class_limit_q[rg_dec_idx[1:0]]};
      rg_dec_credit: rg_rmux = {8'd0, rg_credit_timer_q, 8'd0, rg_credit_thresh_q};
      rg_dec_sync: rg_rmux = {16'd0, rg_sync_interval_q};
      rg_dec_replay: rg_rmux = {16'd0, rg_replay_timeout_q};
      rg_dec_retry: rg_rmux = {24'd0, rg_retry_limit_q};
      rg_dec_quiet: rg_rmux = {16'd0, rg_init_quiet_q};
      rg_dec_cnt: rg_rmux = rg_cnt_rd;
      default: rg_rmux = 32'd0;
    endcase
  end

  // Sample read data, write base and error in the setup phase
  // The write base is the old value of the addressed register for the byte merge.
  // Only registers that change by writes alone use it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ready_q <= 1'b0;
      rg_rdata_q <= 32'd0;
      rg_wbase_q <= 32'd0;
      rg_err_q   <= 1'b0;
    end else begin
      rg_ready_q <= 1'b1;
      if (rg_setup) begin
        rg_rdata_q <= pwrite ? 32'd0 : rg_rmux;
        rg_wbase_q <= rg_rmux;
        rg_err_q   <= ~rg_mapped;
      end
    end
  end

  // Merge write data under byte enables
  wire [31:0] rg_wvalue = (rg_wbase_q & ~rg_wmask) | (pwdata & rg_wmask);

  // Write configuration registers
  integer v;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_die_id_q <= 8'd0;
      rg_irq_enable_q <= {TBL_NUM_IRQ{1'b0}};
      rg_vc_weight_lo_q <= {4{TBL_DEF_WEIGHT}};
      rg_vc_weight_hi_q <= {4{TBL_DEF_WEIGHT}};
      rg_port_weight_q <= {4{TBL_DEF_WEIGHT}};
      for (v = 0; v < TBL_NUM_VC; v = v + 1) rg_vc_cap_q[v] <= TBL_DEF_CAP;
      for (v = 0; v < TBL_NUM_CLASS; v = v + 1) rg_class_limit_q[v] <= TBL_DEF_CLASS_LIMIT;
      rg_credit_thresh_q <= TBL_DEF_CREDIT_THRESH;
      rg_credit_timer_q <= TBL_DEF_CREDIT_TIMER;
      rg_sync_interval_q <= TBL_DEF_SYNC_INTERVAL;
      rg_replay_timeout_q <= TBL_DEF_REPLAY_TIMEOUT;
      rg_retry_limit_q <= TBL_DEF_RETRY_LIMIT;
      rg_init_quiet_q <= TBL_DEF_INIT_QUIET;
    end else if (rg_wr) begin
      if (rg_hit_die) rg_die_id_q <= rg_wvalue[7:0];
      if (rg_hit_irq_en) rg_irq_enable_q <= rg_wvalue[TBL_NUM_IRQ-1:0];
      if (rg_hit_vcw_lo) rg_vc_weight_lo_q <= rg_wvalue;
      if (rg_hit_vcw_hi) rg_vc_weight_hi_q <= rg_wvalue;
      if (rg_hit_portw) rg_port_weight_q <= rg_wvalue;
      if (rg_hit_cap) rg_vc_cap_q[rg_cap_idx] <= rg_wvalue[12:0];
      if (rg_hit_limit) rg_class_limit_q[rg_limit_idx] <= rg_wvalue[8:0];
      if (rg_hit_credit) begin
        rg_credit_thresh_q <= rg_wvalue[7:0];
        rg_credit_timer_q  <= rg_wvalue[23:16];
      end
      if (rg_hit_sync) rg_sync_interval_q <= rg_wvalue[15:0];
      if (rg_hit_replay) rg_replay_timeout_q <= rg_wvalue[15:0];
      if (rg_hit_retry) rg_retry_limit_q <= rg_wvalue[7:0];
      if (rg_hit_quiet) rg_init_quiet_q <= rg_wvalue[15:0];
    end
  end

  // Pulse restart
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_restart_q <= 1'b0;
    end else begin
      rg_restart_q <= rg_wr & rg_hit_ctrl & pstrb[0] & pwdata[0];
    end
  end

  // Set and clear interrupt status
  wire [TBL_NUM_IRQ-1:0] rg_irq_set = {
    st_up & ~rg_up_q,
    ev_peer_reset,
    ev_link_fail,
    ev_protocol,
    ev_sync,
    ev_timeout,
    ev_replay,
    ev_seq,
    ev_crc
  };
  wire [TBL_NUM_IRQ-1:0] rg_irq_clr = (rg_wr & rg_hit_irq_st) ?
      (pwdata[TBL_NUM_IRQ-1:0] & rg_wmask[TBL_NUM_IRQ-1:0]) : {TBL_NUM_IRQ{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_irq_status_q <= {TBL_NUM_IRQ{1'b0}};
      rg_up_q <= 1'b0;
    end else begin
      rg_irq_status_q <= (rg_irq_status_q & ~rg_irq_clr) | rg_irq_set;
      rg_up_q <= st_up;
    end
  end

  // Count errors, saturating, cleared by writes
  wire [NUM_CNT-1:0] rg_cnt_inc = {ev_protocol, ev_sync, ev_timeout, ev_replay, ev_seq, ev_crc};
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CNT; c = c + 1) rg_cnt_q[c] <= 32'd0;
    end else begin
      for (c = 0; c < NUM_CNT; c = c + 1) begin
        if (rg_wr && rg_hit_cnt && (rg_cnt_idx == c[2:0])) begin
          rg_cnt_q[c] <= {31'd0, rg_cnt_inc[c]};
        end else if (rg_cnt_inc[c] && (rg_cnt_q[c] != 32'hFFFF_FFFF)) begin
          rg_cnt_q[c] <= rg_cnt_q[c] + 32'd1;
        end
      end
    end
  end

  // Drive outputs
  assign prdata = rg_rdata_q;
  assign pready = rg_ready_q;
  assign pslverr = psel & penable & rg_ready_q & rg_err_q;
  assign irq = |(rg_irq_status_q & rg_irq_enable_q);

  genvar g;
  generate
    for (g = 0; g < TBL_NUM_VC; g = g + 1) begin : g_cap
      assign cfg_vc_cap[13*g+:13] = rg_vc_cap_q[g];
    end
    for (g = 0; g < TBL_NUM_CLASS; g = g + 1) begin : g_limit
      assign cfg_class_limit[9*g+:9] = rg_class_limit_q[g];
    end
  endgenerate

  assign cfg_vc_weight = {rg_vc_weight_hi_q, rg_vc_weight_lo_q};
  assign cfg_port_weight = rg_port_weight_q;
  assign cfg_credit_thresh = rg_credit_thresh_q;
  assign cfg_credit_timer = rg_credit_timer_q;
  assign cfg_sync_interval = rg_sync_interval_q;
  assign cfg_replay_timeout = rg_replay_timeout_q;
  assign cfg_retry_limit = rg_retry_limit_q;
  assign cfg_init_quiet = rg_init_quiet_q;
  assign cfg_die_id = rg_die_id_q;
  assign cfg_restart = rg_restart_q;

endmodule
