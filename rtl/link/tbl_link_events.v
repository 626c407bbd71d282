// Link layer event merge

module tbl_link_events (
    // The merge holds no state. It takes the clock and reset so that, laid out
    // alone, its paths are timed against the port budgets of the build.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire clk,
    input  wire rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire ev_malformed,
    input  wire ev_nofit,
    input  wire ev_overflow,
    output wire ev_protocol
);

  assign ev_protocol = ev_malformed | ev_nofit | ev_overflow;

endmodule
