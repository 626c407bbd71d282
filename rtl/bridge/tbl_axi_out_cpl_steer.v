// Outbound bridge completion steering

module tbl_axi_out_cpl_steer (
    // The steering holds no state. It takes the clock and reset so that, laid
    // out alone, its paths are timed against the port budgets of the build.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire clk,
    input wire rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [7:0] sg_cpl_rd,
    input wire [7:0] sg_cpl_wr,
    input wire [15:0] sg_cpl_port,
    output wire [31:0] port_rc_valid,
    output wire [31:0] port_wc_valid
);

  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_port
      reg [7:0] lane_here;
      integer l;

      // Pick the completion lanes of this port
      always @(*) begin
        for (l = 0; l < 8; l = l + 1) begin
          lane_here[l] = (sg_cpl_port[2*l+:2] == p);
        end
      end

      assign port_rc_valid[8*p+:8] = sg_cpl_rd & lane_here;
      assign port_wc_valid[8*p+:8] = sg_cpl_wr & lane_here;
    end
  endgenerate

endmodule
