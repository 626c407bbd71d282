// tbl_apb_regs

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

  assign prdata = {32{1'b0}};
  assign pready = 1'b0;
  assign pslverr = 1'b0;
  assign irq = 1'b0;
  assign cfg_vc_weight = {64{1'b0}};
  assign cfg_port_weight = {32{1'b0}};
  assign cfg_vc_cap = {104{1'b0}};
  assign cfg_class_limit = {36{1'b0}};
  assign cfg_credit_thresh = {8{1'b0}};
  assign cfg_credit_timer = {8{1'b0}};
  assign cfg_sync_interval = {16{1'b0}};
  assign cfg_replay_timeout = {16{1'b0}};
  assign cfg_retry_limit = {8{1'b0}};
  assign cfg_init_quiet = {16{1'b0}};
  assign cfg_die_id = {8{1'b0}};
  assign cfg_restart = 1'b0;

endmodule
