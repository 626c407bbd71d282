// Simulation model of the 64x256 fakeram macro

module fakeram7_64x256 (
    output reg [255:0] rd_out,
    input wire [5:0] addr_in,
    input wire we_in,
    input wire [255:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [255:0] mem[0:64-1];

  // Write, or read into the output register
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
