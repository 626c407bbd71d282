// Transmit packer debit gate

module tbl_tx_debit_gate (
    // The gate holds no state. It takes the clock and reset so that, laid out
    // alone, its paths are timed against the port budgets of the build.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire clk,
    input wire rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire lc_flush,
    input wire [1:0] gnt_valid,
    output wire [1:0] pk_debit_valid
);

  // Debit the tracker in the grant cycle
  assign pk_debit_valid = gnt_valid & {2{~lc_flush}};

endmodule
