// Receive buffer free list proof harness

module tbl_rxbuf_free_fv #(
    parameter integer ROWS = 32,
    parameter integer AW   = $clog2(ROWS)
) (
    input wire clk,
    input wire rst_n,
    input wire [AW-1:0] row_pick,
    input wire alloc,
    input wire release_valid,
    input wire [AW-1:0] release_row
);


  // Hold reset for the first cycle only
  reg start_q = 1'b1;
  always @(posedge clk) start_q <= 1'b0;

  always @(*) assume (rst_n == !start_q);

  // Follow one row, chosen freely in the reset cycle
  reg [AW-1:0] row_q;
  always @(posedge clk) begin
    if (start_q) row_q <= row_pick;
  end

  // Free list under proof
  wire has_free;
  wire [AW-1:0] alloc_row;
  wire [AW:0] free_count;

  tbl_rxbuf_free #(
      .DEPTH(ROWS)
  ) u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (1'b0),
      .fl_alloc      (alloc),
      .fl_has_free   (has_free),
      .fl_alloc_row  (alloc_row),
      .fl_release    (release_valid),
      .fl_release_row(release_row),
      .fl_count      (free_count)
  );

  // Count rows held by their owners, and whether the followed row is held
  reg [AW:0] held_q;
  reg row_held_q;
  reg [AW-1:0] row_at_q;
  wire take_row = alloc && alloc_row == row_q;
  wire give_row = release_valid && release_row == row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 0;
      row_held_q <= 1'b0;
    end else begin
      held_q <= held_q + alloc - release_valid;
      if (take_row) row_held_q <= 1'b1;
      else if (give_row) row_held_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (give_row) row_at_q <= u_free.fl_wr_q;
  end

  // Allocate only when a row is free, and release only rows that are held
  always @(*) begin
    if (alloc) assume (has_free);
    if (release_valid) assume (held_q != 0);
    if (give_row) assume (row_held_q && !take_row);
  end

  // Rows in the queue, from the read pointer
  wire [AW-1:0] queued = u_free.fl_wr_q - u_free.fl_rd_q;
  wire row_fresh = {1'b0, row_q} >= u_free.fl_fresh_q;
  wire row_queued = !row_held_q && !row_fresh;
  wire [AW-1:0] row_at_value = (u_free.fl_pend_q && u_free.fl_pend_at_q == row_at_q) ?
      u_free.fl_pend_row_q : u_free.fl_fifo_q[row_at_q];

  // Never hand out a held row, and never lose a free one
  always @(*) begin
    if (rst_n && !start_q) begin
      if (take_row) assert (!row_held_q);
      assert (free_count + held_q == ROWS);
      if (row_held_q) assert (!row_fresh);
      if (row_queued) begin
        assert (u_free.fl_cnt_q != 0 && AW'(row_at_q - u_free.fl_rd_q) < u_free.fl_cnt_q);
        assert (row_at_value == row_q);
      end
    end
  end

  // Invariants that make the proof inductive
  always @(*) begin
    if (rst_n && !start_q) begin
      assert (u_free.fl_fresh_q <= ROWS && u_free.fl_cnt_q <= u_free.fl_fresh_q);
      assert (held_q == u_free.fl_fresh_q - u_free.fl_cnt_q);
      assert (queued == u_free.fl_cnt_q[AW-1:0]);
      assert (u_free.fl_cnt_inc_q == u_free.fl_cnt_q + 1'b1);
      assert (u_free.fl_cnt_dec_q == (AW + 1)'(u_free.fl_cnt_q - 1'b1));
      assert (u_free.fl_nz_q == (u_free.fl_cnt_q != 0));
      if (u_free.fl_pend_q) assert (u_free.fl_pend_at_q == AW'(u_free.fl_wr_q - 1'b1));
    end
  end

  // Each queued entry holds the followed row only at its own place
  genvar gp;
  generate
    for (gp = 0; gp < ROWS; gp = gp + 1) begin : g_entry
      wire pending = u_free.fl_pend_q && u_free.fl_pend_at_q == gp;
      wire [AW-1:0] value = pending ? u_free.fl_pend_row_q : u_free.fl_fifo_q[gp];
      wire in_queue = AW'(gp - u_free.fl_rd_q) < u_free.fl_cnt_q;
      always @(*) begin
        if (rst_n && !start_q && in_queue && value == row_q) begin
          assert (row_queued && row_at_q == gp);
        end
      end
    end
  endgenerate

  // Reach a row handed out, returned and handed out again
  reg row_back_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_back_q <= 1'b0;
    else if (give_row) row_back_q <= 1'b1;
  end

  always @(*) begin
    if (rst_n && !start_q) cover (row_back_q && take_row && u_free.fl_pend_q);
  end

endmodule
