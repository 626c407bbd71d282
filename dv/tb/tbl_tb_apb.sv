// APB4 driver

module tbl_tb_apb #(
    parameter int INST = 0
) (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  import tbl_tb_ref::*;

  localparam int MAX_WAIT = 64;

  // Cycle of the last access phase, and its wait states
  longint last_done_cycle = -1;
  int     last_waits = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Run one transfer from the next clock edge
  task automatic transfer(input bit is_write, input bit [11:0] addr, input bit [31:0] wdata,
                          output bit [31:0] rdata, output bit slverr);
    int waits;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= is_write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= is_write ? 4'hF : 4'h0;
    pprot   <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits >= MAX_WAIT) begin
        fail($sformatf("APB %0d: no PREADY within %0d cycles at %h", INST, MAX_WAIT, addr));
        break;
      end
    end
    rdata           = prdata;
    slverr          = (pslverr === 1'b1);
    last_done_cycle = cycle;
    last_waits      = waits;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] wdata);
    bit [31:0] rdata;
    bit slverr;
    transfer(1'b1, addr, wdata, rdata, slverr);
    if (slverr) fail($sformatf("APB %0d: write of %h got PSLVERR", INST, addr));
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] rdata);
    bit slverr;
    transfer(1'b0, addr, 32'h0, rdata, slverr);
    if (slverr) fail($sformatf("APB %0d: read of %h got PSLVERR", INST, addr));
  endtask

endmodule
