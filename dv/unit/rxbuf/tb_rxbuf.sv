// Receive buffer unit testbench

module tb_rxbuf;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic done_ep;
  logic done_sw;
  int   checks_ep;
  int   checks_sw;
  int   errors_ep;
  int   errors_sw;

  // Endpoint build, two consumer groups
  tb_rxbuf_env #(
      .NCONS      (2),
      .SEED_OFFSET(0)
  ) u_endpoint (
      .clk   (clk),
      .done  (done_ep),
      .checks(checks_ep),
      .errors(errors_ep)
  );

  // Switch build, one consumer group per VC
  tb_rxbuf_env #(
      .NCONS      (8),
      .SEED_OFFSET(7919)
  ) u_switch (
      .clk   (clk),
      .done  (done_sw),
      .checks(checks_sw),
      .errors(errors_sw)
  );

  initial begin
    wait (done_ep === 1'b1 && done_sw === 1'b1);
    #10;
    $display("tb_rxbuf: %0d checks, %0d errors", checks_ep + checks_sw, errors_ep + errors_sw);
    if (errors_ep + errors_sw > 0) $fatal(1);
    $finish;
  end

endmodule
