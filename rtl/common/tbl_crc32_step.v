// CRC-32 over one beat

module tbl_crc32_step (
    input wire [31:0] crc_in,
    input wire [1023:0] data,
    output reg [31:0] crc_out
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  integer i;
  reg feedback;

  // Fold the beat in byte order, least significant bit first
  always @* begin
    crc_out = crc_in;
    for (i = 0; i < 1024; i = i + 1) begin
      feedback = crc_out[0] ^ data[i];
      crc_out = {1'b0, crc_out[31:1]} ^ (feedback ? POLY_REFLECTED : 32'd0);
    end
  end

endmodule
