// tbl_rxbuf

module tbl_rxbuf #(
    parameter integer NCONS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire up_valid,
    input wire [7:0] up_slot_valid,
    input wire [23:0] up_slot_vc,
    input wire [7:0] up_slot_pool,
    input wire [7:0] up_slot_som,
    input wire [7:0] up_slot_eom,
    input wire [1023:0] up_slots,
    output wire [7:0] rb_vc_avail,
    input wire [NCONS-1:0] cn_req_valid,
    input wire [NCONS*3-1:0] cn_req_vc,
    output wire [NCONS-1:0] cn_req_ready,
    output wire [NCONS-1:0] rb_rsp_valid,
    output wire [NCONS*3-1:0] rb_rsp_vc,
    output wire [NCONS*1024-1:0] rb_rsp_row,
    output wire [NCONS*3-1:0] rb_rsp_first,
    output wire [NCONS*4-1:0] rb_rsp_count,
    input wire [NCONS-1:0] cn_free_valid,
    input wire [NCONS*3-1:0] cn_free_vc,
    input wire [NCONS-1:0] cn_free_pool,
    input wire [NCONS*5-1:0] cn_free_cnt,
    output wire ev_overflow
);

  assign rb_vc_avail = {8{1'b0}};
  assign cn_req_ready = {NCONS{1'b0}};
  assign rb_rsp_valid = {NCONS{1'b0}};
  assign rb_rsp_vc = {NCONS*3{1'b0}};
  assign rb_rsp_row = {NCONS*1024{1'b0}};
  assign rb_rsp_first = {NCONS*3{1'b0}};
  assign rb_rsp_count = {NCONS*4{1'b0}};
  assign ev_overflow = 1'b0;

endmodule
