// CRC-32 over one beat

module tbl_crc32_step (
    input  wire [  31:0] crc_in,
    input  wire [1023:0] data,
    output wire [  31:0] crc_out
);

  localparam integer DATA_W = 1024;
  localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  // Advance the CRC register by one bit with zero data
  function [31:0] crc_shift;
    input [31:0] crc;
    begin
      crc_shift = {1'b0, crc[31:1]} ^ (crc[0] ? POLY_REFLECTED : 32'd0);
    end
  endfunction

  // Collect, for output bit b, the data bits whose lone response sets it.
  // Data bit i enters as the polynomial and then shifts 1023-i times.
  function [DATA_W-1:0] crc_mask;
    input [4:0] b;
    reg [31:0] column;
    integer i;
    begin
      column = POLY_REFLECTED;
      for (i = DATA_W - 1; i >= 0; i = i - 1) begin
        crc_mask[i] = column[b];
        column = crc_shift(column);
      end
    end
  endfunction

  // Fold the register into the first 32 data bits, as the serial form does,
  // so each output bit is the parity of a constant set and builds as a tree
  wire [DATA_W-1:0] crc_folded = data ^ {{(DATA_W - 32) {1'b0}}, crc_in};

  genvar b;
  generate
    for (b = 0; b < 32; b = b + 1) begin : g_bit
      localparam [DATA_W-1:0] MASK = crc_mask(b);
      assign crc_out[b] = ^(MASK & crc_folded);
    end
  endgenerate

endmodule
