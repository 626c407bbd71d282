// CRC-32 against the zlib vectors

module tb_crc;

  localparam string VECTORS = "dv/tests/cases/crc_vectors.txt";

  logic [2047:0] flit;
  logic [31:0] expected;
  logic [31:0] crc_beat0;
  logic [31:0] crc_beat1;
  integer fd;
  integer count;
  integer checks;
  integer errors;

  tbl_crc32_step u_beat0 (
      .crc_in (32'hFFFF_FFFF),
      .data   (flit[1023:0]),
      .crc_out(crc_beat0)
  );

  tbl_crc32_step u_beat1 (
      .crc_in (crc_beat0),
      .data   (flit[2047:1024]),
      .crc_out(crc_beat1)
  );

  initial begin
    checks = 0;
    errors = 0;
    fd = $fopen(VECTORS, "r");
    if (fd == 0) begin
      $error("cannot open %s", VECTORS);
      errors = errors + 1;
    end else begin
      // Compare every vector with the two-beat CRC
      while (!$feof(fd)) begin
        count = $fscanf(fd, "%h %h\n", flit, expected);
        if (count == 2) begin
          #1;
          checks = checks + 1;
          if ((crc_beat1 ^ 32'hFFFF_FFFF) !== expected) begin
            $error("vector %0d: crc %08x, expected %08x", checks, crc_beat1 ^ 32'hFFFF_FFFF,
                   expected);
            errors = errors + 1;
          end
        end
      end
      $fclose(fd);
    end
    if (checks == 0) begin
      $error("no vectors read");
      errors = errors + 1;
    end
    $display("tb_crc: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  end

endmodule
