// Switch-port netlist leaving reset from unknown values

module tb_switch_reset;

  localparam int HALF_PERIOD = 1111;
  localparam int RESET_CYCLES = 20;
  localparam int IDLE_CYCLES = 500;
  localparam int CHECKS = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_reset = 1'b0;
  logic released = 1'b0;

  wire [7:0] sw_tx_ready, sw_rx_valid, sw_rx_sop, sw_rx_eop;
  wire [8191:0] sw_rx_data;
  wire [  31:0] sw_rx_nslots;
  wire [  31:0] prdata;
  wire pready, pslverr, irq;
  wire pcs_tx_valid, pcs_tx_sof;
  wire [1023:0] pcs_tx_data;

  always #HALF_PERIOD clk = ~clk;

  // Hold every input idle, with every ready input high
  tbl_switch_port u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sw_tx_valid(8'h0),
      .sw_tx_ready(sw_tx_ready),
      .sw_tx_data(8192'h0),
      .sw_tx_nslots(32'h0),
      .sw_tx_sop(8'h0),
      .sw_tx_eop(8'h0),
      .sw_rx_valid(sw_rx_valid),
      .sw_rx_ready(8'hFF),
      .sw_rx_data(sw_rx_data),
      .sw_rx_nslots(sw_rx_nslots),
      .sw_rx_sop(sw_rx_sop),
      .sw_rx_eop(sw_rx_eop),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr(12'h0),
      .pwdata(32'h0),
      .pstrb(4'h0),
      .pprot(3'h0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .pcs_tx_valid(pcs_tx_valid),
      .pcs_tx_ready(1'b1),
      .pcs_tx_sof(pcs_tx_sof),
      .pcs_tx_data(pcs_tx_data),
      .pcs_rx_valid(1'b0),
      .pcs_rx_sof(1'b0),
      .pcs_rx_data(1024'h0)
  );

  // Control outputs, known from the first edge after release
  tbl_gate_known #("sw_tx_ready", 8) u_tx_ready (
      clk,
      released,
      sw_tx_ready
  );
  tbl_gate_known #("sw_rx_valid", 8) u_rx_valid (
      clk,
      released,
      sw_rx_valid
  );
  tbl_gate_known #("pready", 1) u_pready (
      clk,
      released,
      pready
  );
  tbl_gate_known #("irq", 1) u_irq (
      clk,
      released,
      irq
  );
  tbl_gate_known #("pcs_tx_valid", 1) u_pcs_valid (
      clk,
      released,
      pcs_tx_valid
  );

  // The PCS beat, known whenever it is offered
  tbl_gate_known #("pcs_tx_sof", 1) u_pcs_sof (
      clk,
      released && pcs_tx_valid,
      pcs_tx_sof
  );
  tbl_gate_known #("pcs_tx_data", 1024) u_pcs_data (
      clk,
      released && pcs_tx_valid,
      pcs_tx_data
  );

  // Ready and valid outputs low in reset
  int reset_samples = 0;
  int reset_errors = 0;
  always @(negedge clk) begin
    if (in_reset) begin
      reset_samples++;
      if (sw_tx_ready !== 8'h00 || sw_rx_valid !== 8'h00 || pready !== 1'b0 ||
          pcs_tx_valid !== 1'b0) begin
        if (reset_errors == 0)
          $error(
              "ready or valid output not low in reset at time %0t: stream ready %b, stream valid %b, pready %b, PCS valid %b",
              $time,
              sw_tx_ready,
              sw_rx_valid,
              pready,
              pcs_tx_valid
          );
        reset_errors++;
      end
    end
  end

  int outputs_unknown;
  int samples;
  int offered;

  initial begin
    $display(
        "tb_switch_reset: netlist from unknown values, rst_n low for %0d cycles, then %0d idle cycles",
        RESET_CYCLES, IDLE_CYCLES);

    // Assert reset between edges, hold it, release it after a falling edge
    #1;
    in_reset = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    in_reset = 1'b0;
    @(posedge clk);
    released = 1'b1;
    $display("tb_switch_reset: reset released at time %0t", $time);

    // Run idle, then count the outputs seen unknown
    repeat (IDLE_CYCLES - 1) @(posedge clk);
    @(negedge clk);
    #1;
    released = 1'b0;
    outputs_unknown = 0;
    samples = u_tx_ready.samples;
    offered = u_pcs_data.samples;
    if (u_tx_ready.unknown > 0) outputs_unknown++;
    if (u_rx_valid.unknown > 0) outputs_unknown++;
    if (u_pready.unknown > 0) outputs_unknown++;
    if (u_irq.unknown > 0) outputs_unknown++;
    if (u_pcs_valid.unknown > 0) outputs_unknown++;
    if (u_pcs_sof.unknown > 0) outputs_unknown++;
    if (u_pcs_data.unknown > 0) outputs_unknown++;
    $display(
        "FIGURE reset from X: %0d of %0d checked outputs unknown in %0d cycles after release, %0d PCS beats offered",
        outputs_unknown, CHECKS, samples, offered);
    $display("FIGURE reset from X: %0d of %0d cycles in reset with a ready or valid output not low",
             reset_errors, reset_samples);
    if (samples != IDLE_CYCLES || reset_samples != RESET_CYCLES)
      $error(
          "sampled %0d cycles after release and %0d in reset, expected %0d and %0d",
          samples,
          reset_samples,
          IDLE_CYCLES,
          RESET_CYCLES
      );
    else if (outputs_unknown == 0 && reset_errors == 0) $display("tb_switch_reset: PASS");
    else $display("tb_switch_reset: FAIL");
    $finish;
  end
endmodule
