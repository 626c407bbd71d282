// tbl_tx_packer

module tbl_tx_packer #(
    parameter integer NSRC = 20,
    parameter [NSRC*3-1:0] SRC_VC = {NSRC{3'd0}},
    parameter [NSRC*2-1:0] SRC_PORT = {NSRC{2'd0}}
) (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire [NSRC-1:0] src_valid,
    output wire [NSRC-1:0] src_ready,
    input wire [NSRC*1024-1:0] src_row,
    input wire [NSRC*4-1:0] src_nslots,
    input wire [NSRC-1:0] src_eom,
    input wire [63:0] cfg_vc_weight,
    input wire [31:0] cfg_port_weight,
    input wire [103:0] cfg_vc_cap,
    input wire [103:0] trk_res_avail,
    input wire [103:0] trk_sh_used,
    input wire [12:0] trk_sh_avail,
    output wire [1:0] pk_debit_valid,
    output wire [5:0] pk_debit_vc,
    output wire [1:0] pk_debit_pool,
    output wire [9:0] pk_debit_cnt,
    output wire pk_flit_valid,
    input wire pk_flit_ready,
    output wire [2047:0] pk_flit_data,
    output wire [29:0] pk_flit_kinds
);

  assign src_ready = {NSRC{1'b0}};
  assign pk_debit_valid = {2{1'b0}};
  assign pk_debit_vc = {6{1'b0}};
  assign pk_debit_pool = {2{1'b0}};
  assign pk_debit_cnt = {10{1'b0}};
  assign pk_flit_valid = 1'b0;
  assign pk_flit_data = {2048{1'b0}};
  assign pk_flit_kinds = {30{1'b0}};

endmodule
