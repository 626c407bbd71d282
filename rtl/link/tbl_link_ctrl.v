// Link control

module tbl_link_ctrl (
    input wire clk,
    input wire rst_n,
    input wire rx_flit_good,
    input wire [2:0] rx_flit_type,
    input wire rx_flit_linkup,
    input wire rx_flit_init_ack,
    input wire rp_link_fail,
    input wire cfg_restart,
    input wire [15:0] cfg_init_quiet,
    output wire lc_up,
    output wire lc_initializing,
    output wire lc_failed,
    output wire lc_send_init,
    output wire lc_init_ack,
    output wire lc_rx_open,
    output wire lc_flush,
    output wire ev_peer_reset
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Name the one-hot states
  localparam integer ST_FLUSH = 0;
  localparam integer ST_QUIET = 1;
  localparam integer ST_WAIT = 2;
  localparam integer ST_ACKED = 3;
  localparam integer ST_UP = 4;
  localparam integer ST_N = 5;

  reg [ST_N-1:0] lc_state_q;
  reg [ST_N-1:0] lc_state_d;
  reg [15:0] lc_quiet_q;
  reg lc_failed_q;
  reg lc_peer_reset_q;

  // Decode the received flit
  wire lc_init_flit = rx_flit_good & (rx_flit_type == TBL_FT_INIT);
  wire lc_peer_init = lc_init_flit & ~rx_flit_init_ack;
  wire lc_peer_init_ack = lc_init_flit & rx_flit_init_ack;
  wire lc_peer_linkup = rx_flit_good & rx_flit_linkup;

  wire lc_peer_reset = lc_state_q[ST_UP] & lc_peer_init;
  wire lc_reinit = rp_link_fail | cfg_restart | lc_peer_reset;
  wire lc_quiet_last = (lc_quiet_q <= 16'd1);

  // Choose the next state
  always @* begin
    lc_state_d = {ST_N{1'b0}};
    if (lc_reinit) begin
      lc_state_d[ST_FLUSH] = 1'b1;
    end else begin
      case (1'b1)
        lc_state_q[ST_FLUSH]: lc_state_d[ST_QUIET] = 1'b1;
        lc_state_q[ST_QUIET]: begin
          if (lc_quiet_last) lc_state_d[ST_WAIT] = 1'b1;
          else lc_state_d[ST_QUIET] = 1'b1;
        end
        lc_state_q[ST_WAIT]: begin
          if (lc_peer_init_ack) lc_state_d[ST_UP] = 1'b1;
          else if (lc_peer_init) lc_state_d[ST_ACKED] = 1'b1;
          else lc_state_d[ST_WAIT] = 1'b1;
        end
        lc_state_q[ST_ACKED]: begin
          if (lc_peer_init_ack | lc_peer_linkup) lc_state_d[ST_UP] = 1'b1;
          else lc_state_d[ST_ACKED] = 1'b1;
        end
        lc_state_q[ST_UP]: lc_state_d[ST_UP] = 1'b1;
        default: lc_state_d[ST_FLUSH] = 1'b1;
      endcase
    end
  end

  // Enter the flush state from reset, so the first cycle after reset flushes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_state_q <= {{(ST_N - 1) {1'b0}}, 1'b1};
    end else begin
      lc_state_q <= lc_state_d;
    end
  end

  // Count the quiet period
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_quiet_q <= 16'd0;
    end else if (lc_state_q[ST_FLUSH]) begin
      lc_quiet_q <= cfg_init_quiet;
    end else if (lc_state_q[ST_QUIET] && !lc_quiet_last) begin
      lc_quiet_q <= lc_quiet_q - 16'd1;
    end
  end

  // Track failure and peer reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_failed_q <= 1'b0;
      lc_peer_reset_q <= 1'b0;
    end else begin
      if (rp_link_fail) lc_failed_q <= 1'b1;
      else if (lc_state_d[ST_UP] && !lc_state_q[ST_UP]) lc_failed_q <= 1'b0;
      lc_peer_reset_q <= lc_peer_reset;
    end
  end

  assign lc_up = lc_state_q[ST_UP];
  assign lc_initializing = ~lc_state_q[ST_UP];
  assign lc_failed = lc_failed_q;
  assign lc_send_init = ~lc_state_q[ST_UP];
  assign lc_init_ack = lc_state_q[ST_ACKED];
  assign lc_rx_open = lc_state_q[ST_ACKED] | lc_state_q[ST_UP];
  assign lc_flush = lc_state_q[ST_FLUSH];
  assign ev_peer_reset = lc_peer_reset_q;

endmodule
