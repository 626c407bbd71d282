// Endpoint netlist leaving reset from unknown values

module tb_endpoint_reset;

  localparam int HALF_PERIOD = 1111;
  localparam int RESET_CYCLES = 20;
  localparam int IDLE_CYCLES = 500;
  localparam int CHECKS = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_reset = 1'b0;
  logic released = 1'b0;

  wire [3:0] s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid;
  wire [3:0] s_axi_rlast;
  wire [23:0] s_axi_bid, s_axi_rid;
  wire [7:0] s_axi_bresp, s_axi_rresp;
  wire [2047:0] s_axi_rdata;
  wire m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready;
  wire m_axi_wlast;
  wire [3:0] m_axi_awid, m_axi_arid;
  wire [47:0] m_axi_awaddr, m_axi_araddr;
  wire [7:0] m_axi_awlen, m_axi_arlen;
  wire [2:0] m_axi_awsize, m_axi_arsize;
  wire [1:0] m_axi_awburst, m_axi_arburst;
  wire [1023:0] m_axi_wdata;
  wire [ 127:0] m_axi_wstrb;
  wire [  31:0] prdata;
  wire pready, pslverr, irq;
  wire pcs_tx_valid, pcs_tx_sof;
  wire [1023:0] pcs_tx_data;

  always #HALF_PERIOD clk = ~clk;

  // Hold every input idle, with every ready input high
  tbl_endpoint u_ep (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awvalid(4'h0),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid(24'h0),
      .s_axi_awaddr(192'h0),
      .s_axi_awlen(32'h0),
      .s_axi_awsize(12'h0),
      .s_axi_awburst(8'h0),
      .s_axi_awqos(16'h0),
      .s_axi_awuser(32'h0),
      .s_axi_wvalid(4'h0),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(2048'h0),
      .s_axi_wstrb(256'h0),
      .s_axi_wlast(4'h0),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(4'hF),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(4'h0),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid(24'h0),
      .s_axi_araddr(192'h0),
      .s_axi_arlen(32'h0),
      .s_axi_arsize(12'h0),
      .s_axi_arburst(8'h0),
      .s_axi_arqos(16'h0),
      .s_axi_aruser(32'h0),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(4'hF),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(4'h0),
      .m_axi_bresp(2'h0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(4'h0),
      .m_axi_rdata(1024'h0),
      .m_axi_rresp(2'h0),
      .m_axi_rlast(1'b0),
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
  tbl_gate_known #("s_axi_awready", 4) u_awready (
      clk,
      released,
      s_axi_awready
  );
  tbl_gate_known #("s_axi_wready", 4) u_wready (
      clk,
      released,
      s_axi_wready
  );
  tbl_gate_known #("s_axi_bvalid", 4) u_bvalid (
      clk,
      released,
      s_axi_bvalid
  );
  tbl_gate_known #("s_axi_arready", 4) u_arready (
      clk,
      released,
      s_axi_arready
  );
  tbl_gate_known #("s_axi_rvalid", 4) u_rvalid (
      clk,
      released,
      s_axi_rvalid
  );
  tbl_gate_known #("m_axi_awvalid", 1) u_m_awvalid (
      clk,
      released,
      m_axi_awvalid
  );
  tbl_gate_known #("m_axi_wvalid", 1) u_m_wvalid (
      clk,
      released,
      m_axi_wvalid
  );
  tbl_gate_known #("m_axi_bready", 1) u_m_bready (
      clk,
      released,
      m_axi_bready
  );
  tbl_gate_known #("m_axi_arvalid", 1) u_m_arvalid (
      clk,
      released,
      m_axi_arvalid
  );
  tbl_gate_known #("m_axi_rready", 1) u_m_rready (
      clk,
      released,
      m_axi_rready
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
      if (s_axi_awready !== 4'h0 || s_axi_wready !== 4'h0 || s_axi_bvalid !== 4'h0 ||
          s_axi_arready !== 4'h0 || s_axi_rvalid !== 4'h0 || m_axi_awvalid !== 1'b0 ||
          m_axi_wvalid !== 1'b0 || m_axi_bready !== 1'b0 || m_axi_arvalid !== 1'b0 ||
          m_axi_rready !== 1'b0 || pready !== 1'b0 || pcs_tx_valid !== 1'b0) begin
        if (reset_errors == 0)
          $error(
              "ready or valid output not low in reset at time %0t: awready %b wready %b arready %b bvalid %b rvalid %b, HBM awvalid %b wvalid %b arvalid %b bready %b rready %b, pready %b, PCS valid %b",
              $time,
              s_axi_awready,
              s_axi_wready,
              s_axi_arready,
              s_axi_bvalid,
              s_axi_rvalid,
              m_axi_awvalid,
              m_axi_wvalid,
              m_axi_arvalid,
              m_axi_bready,
              m_axi_rready,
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
        "tb_endpoint_reset: netlist from unknown values, rst_n low for %0d cycles, then %0d idle cycles",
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
    $display("tb_endpoint_reset: reset released at time %0t", $time);

    // Run idle, then count the outputs seen unknown
    repeat (IDLE_CYCLES - 1) @(posedge clk);
    @(negedge clk);
    #1;
    released = 1'b0;
    outputs_unknown = 0;
    samples = u_awready.samples;
    offered = u_pcs_data.samples;
    if (u_awready.unknown > 0) outputs_unknown++;
    if (u_wready.unknown > 0) outputs_unknown++;
    if (u_bvalid.unknown > 0) outputs_unknown++;
    if (u_arready.unknown > 0) outputs_unknown++;
    if (u_rvalid.unknown > 0) outputs_unknown++;
    if (u_m_awvalid.unknown > 0) outputs_unknown++;
    if (u_m_wvalid.unknown > 0) outputs_unknown++;
    if (u_m_bready.unknown > 0) outputs_unknown++;
    if (u_m_arvalid.unknown > 0) outputs_unknown++;
    if (u_m_rready.unknown > 0) outputs_unknown++;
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
    else if (outputs_unknown == 0 && reset_errors == 0) $display("tb_endpoint_reset: PASS");
    else $display("tb_endpoint_reset: FAIL");
    $finish;
  end
endmodule
