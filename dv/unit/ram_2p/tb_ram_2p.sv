// Two-port RAM wrapper against a reference array

module tb_ram_2p_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 8,
    parameter int AW = 6,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   checks,
    output int   hits,
    output int   errors
);

  logic wr_en;
  logic [AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[DEPTH];
  logic [DEPTH-1:0] written;
  logic expect_valid;
  logic expect_known;
  logic [WIDTH-1:0] expect_data;

  tbl_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW   (AW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Fill whole 32-bit words, then cut to the width
  localparam int WORDS = (WIDTH + 31) / 32;
  function automatic logic [WIDTH-1:0] random_word();
    logic [32*WORDS-1:0] word;
    for (int b = 0; b < WORDS; b++) word[32*b+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  initial begin
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    written = '0;
    expect_valid = 1'b0;
    expect_known = 1'b0;
    expect_data = '0;
    checks = 0;
    hits = 0;
    errors = 0;
    done = 1'b0;
    wait (start);

    for (int n = 0; n < CYCLES; n++) begin
      // Drive a random write and read, often to one address
      @(negedge clk);
      wr_en   = ($urandom_range(3) != 0);
      rd_en   = ($urandom_range(3) != 0);
      wr_addr = AW'($urandom_range(DEPTH - 1));
      rd_addr = ($urandom_range(2) == 0) ? wr_addr : AW'($urandom_range(DEPTH - 1));
      wr_data = random_word();

      // Check the read of the cycle before
      if (expect_valid && expect_known) begin
        checks++;
        if (rd_data !== expect_data) begin
          errors++;
          if (errors <= 10)
            $error("%0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expect_data);
        end
      end

      // Work out what the read must return: the new data on a write to the same entry
      expect_valid = rd_en;
      if (rd_en && wr_en && (rd_addr == wr_addr)) begin
        hits++;
        expect_known = 1'b1;
        expect_data  = wr_data;
      end else begin
        expect_known = written[rd_addr];
        expect_data  = model[rd_addr];
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    if (expect_valid && expect_known) begin
      checks++;
      if (rd_data !== expect_data) errors++;
    end
    done = 1'b1;
  end

endmodule

module tb_ram_2p;

  logic clk = 1'b0;
  logic start = 1'b0;
  always #1 clk = !clk;

  localparam int CASES = 6;
  logic done  [CASES];
  int   checks[CASES];
  int   hits  [CASES];
  int   errors[CASES];

  // Flops, then each macro with tiled depth and width
  tb_ram_2p_case #(
      .DEPTH(64),
      .WIDTH(38),
      .AW(6)
  ) u_flops (
      clk,
      start,
      done[0],
      checks[0],
      hits[0],
      errors[0]
  );
  tb_ram_2p_case #(
      .DEPTH(256),
      .WIDTH(38),
      .AW(8)
  ) u_tag_state (
      clk,
      start,
      done[1],
      checks[1],
      hits[1],
      errors[1]
  );
  tb_ram_2p_case #(
      .DEPTH(1024),
      .WIDTH(10),
      .AW(10)
  ) u_free_list (
      clk,
      start,
      done[2],
      checks[2],
      hits[2],
      errors[2]
  );
  tb_ram_2p_case #(
      .DEPTH(32),
      .WIDTH(150),
      .AW(5)
  ) u_wide_32 (
      clk,
      start,
      done[3],
      checks[3],
      hits[3],
      errors[3]
  );
  tb_ram_2p_case #(
      .DEPTH(64),
      .WIDTH(100),
      .AW(6)
  ) u_wide_64 (
      clk,
      start,
      done[4],
      checks[4],
      hits[4],
      errors[4]
  );
  tb_ram_2p_case #(
      .DEPTH(200),
      .WIDTH(70),
      .AW(8)
  ) u_odd_depth (
      clk,
      start,
      done[5],
      checks[5],
      hits[5],
      errors[5]
  );

  initial begin
    int seed;
    int total_checks;
    int total_errors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ram_2p: seed %0d, %0d arrays", seed, CASES);
    repeat (4) @(posedge clk);
    start = 1'b1;

    total_checks = 0;
    total_errors = 0;
    for (int k = 0; k < CASES; k++) begin
      wait (done[k]);
      $display("tb_ram_2p: array %0d, %0d reads checked, %0d same-entry reads, %0d errors", k,
               checks[k], hits[k], errors[k]);
      // Require reads of written entries and reads of the entry being written
      if (checks[k] < 1000 || hits[k] < 100) begin
        $error("array %0d: too few reads checked", k);
        total_errors++;
      end
      total_checks += checks[k];
      total_errors += errors[k];
    end
    $display("tb_ram_2p: %0d checks, %0d errors", total_checks, total_errors);
    if (total_errors > 0) $fatal(1);
    $finish;
  end

endmodule
