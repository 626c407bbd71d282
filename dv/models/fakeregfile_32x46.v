// Simulation model of the 32x46 register file macro

module fakeregfile_32x46 (
    output reg [45:0] rdata_out,
    input wire [4:0] raddr_in,
    input wire ren_in,
    input wire [45:0] wdata_in,
    input wire [4:0] waddr_in,
    input wire wen_in,
    input wire [45:0] wmask_in,
    input wire rclk,
    input wire wclk
);

  reg [45:0] mem[0:32-1];

  // Write the bits whose mask bit is set
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read into the output register
  // The macro does not define a read of the entry written on the same edge, nor its output
  // after a cycle without a read, so both give X here.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) rdata_out <= mem[raddr_in];
    else rdata_out <= {46{1'bx}};
  end

endmodule
