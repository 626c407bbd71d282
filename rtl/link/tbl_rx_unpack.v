// tbl_rx_unpack

module tbl_rx_unpack (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire ru_valid,
    input wire ru_beat,
    input wire [1023:0] ru_data,
    input wire [29:0] ru_kinds,
    output wire up_valid,
    output wire [7:0] up_slot_valid,
    output wire [23:0] up_slot_vc,
    output wire [7:0] up_slot_pool,
    output wire [7:0] up_slot_som,
    output wire [7:0] up_slot_eom,
    output wire [1023:0] up_slots,
    output wire ev_malformed
);

  assign up_valid = 1'b0;
  assign up_slot_valid = {8{1'b0}};
  assign up_slot_vc = {24{1'b0}};
  assign up_slot_pool = {8{1'b0}};
  assign up_slot_som = {8{1'b0}};
  assign up_slot_eom = {8{1'b0}};
  assign up_slots = {1024{1'b0}};
  assign ev_malformed = 1'b0;

endmodule
