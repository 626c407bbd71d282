// APB register checker

module tbl_apb_regs_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic cfg_restart,
    input logic [8:0] irq_status,
    input logic [8:0] irq_enable
);

  // Manager side: setup then access, payload held through the access phase
  property p_access_after_setup;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty
  a_access_after_setup :
  assert property (p_access_after_setup)
  else $error("APB: setup phase not followed by access phase");

  property p_enable_needs_sel;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty
  a_enable_needs_sel :
  assert property (p_enable_needs_sel)
  else $error("APB: penable without psel");

  property p_payload_stable;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    );
  endproperty
  a_payload_stable :
  assert property (p_payload_stable)
  else $error("APB: payload changed between setup and access");

  property p_no_strobe_on_read;
    @(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0;
  endproperty
  a_no_strobe_on_read :
  assert property (p_no_strobe_on_read)
  else $error("APB: pstrb set on a read");

  // Subordinate side: no wait states, error only in the access phase
  property p_no_wait;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> pready;
  endproperty
  a_no_wait :
  assert property (p_no_wait)
  else $error("APB: wait state inserted");

  property p_err_in_access;
    @(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready;
  endproperty
  a_err_in_access :
  assert property (p_err_in_access)
  else $error("APB: pslverr outside the access phase");

  // Interrupt is the level of enabled status bits
  property p_irq_level;
    @(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable);
  endproperty
  a_irq_level :
  assert property (p_irq_level)
  else $error("APB: irq disagrees with status and enable");

  // Restart lasts one cycle
  property p_restart_pulse;
    @(posedge clk) disable iff (!rst_n) cfg_restart |=> !cfg_restart;
  endproperty
  a_restart_pulse :
  assert property (p_restart_pulse)
  else $error("APB: restart held for more than one cycle");

  // Nothing is accepted in reset
  always @(posedge clk) begin
    if (!rst_n && pready) $error("APB: pready asserted in reset");
  end

endmodule

bind tbl_apb_regs tbl_apb_regs_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .pready     (pready),
    .pslverr    (pslverr),
    .irq        (irq),
    .cfg_restart(cfg_restart),
    .irq_status (rg_irq_status_q),
    .irq_enable (rg_irq_enable_q)
);
