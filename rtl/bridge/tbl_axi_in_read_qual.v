// Inbound bridge read qualifiers

module tbl_axi_in_read_qual (
    // The qualifiers hold no state. They take the clock and reset so that,
    // laid out alone, their paths are timed against the port budgets of the build.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire clk,
    input  wire rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire bq_valid,
    input  wire bq_read,
    input  wire bq_pend,
    input  wire is_want,
    output wire eq_valid,
    output wire dw_pend
);

  // Pass reads of the burst image to the read queue
  assign eq_valid = bq_valid && bq_read;

  // Tell the response unit of a closing burst or a waiting issue
  assign dw_pend  = bq_pend || is_want;

endmodule
