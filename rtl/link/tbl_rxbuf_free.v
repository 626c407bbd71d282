// Receive buffer free rows of one bank

module tbl_rxbuf_free (
    clk,
    rst_n,
    lc_flush,
    fl_alloc,
    fl_has_free,
    fl_alloc_row,
    fl_release,
    fl_release_row,
    fl_count
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Rows of the bank, reduced only for the formal proofs
  parameter integer DEPTH = TBL_RB_BANK_ROWS;

  localparam integer AW = $clog2(DEPTH);
  localparam [AW:0] DEPTH_N = DEPTH[AW:0];

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire fl_alloc;
  output wire fl_has_free;
  output wire [AW-1:0] fl_alloc_row;
  input wire fl_release;
  input wire [AW-1:0] fl_release_row;
  output wire [AW:0] fl_count;

  // Rows never used since the flush are handed out in order. Only returned
  // rows go through the FIFO, so a flush needs no pass over the array.
  reg [AW:0] fl_fresh_q;
  reg [AW-1:0] fl_fifo_q[0:DEPTH-1];
  reg [AW-1:0] fl_rd_q;
  reg [AW-1:0] fl_wr_q;
  reg [AW:0] fl_cnt_q;
  reg [AW:0] fl_cnt_inc_q;
  reg [AW:0] fl_cnt_dec_q;

  // Keep the FIFO's non-empty flag in a register, because the bank picks wait on it
  reg fl_nz_q;
  wire fl_use_fifo = fl_nz_q;
  wire fl_fresh_left = !fl_fresh_q[AW];
  wire fl_pop_fifo = fl_alloc && fl_use_fifo;
  wire fl_pop_fresh = fl_alloc && !fl_use_fifo;

  // Count free rows. The FIFO count keeps its neighbours one up and one down
  // in registers, so the late alloc and release only choose among them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_fresh_q <= {(AW + 1) {1'b0}};
      fl_rd_q <= {AW{1'b0}};
      fl_wr_q <= {AW{1'b0}};
      fl_cnt_q <= {(AW + 1) {1'b0}};
      fl_cnt_inc_q <= {{AW{1'b0}}, 1'b1};
      fl_cnt_dec_q <= {(AW + 1) {1'b1}};
      fl_nz_q <= 1'b0;
    end else if (lc_flush) begin
      fl_fresh_q <= {(AW + 1) {1'b0}};
      fl_rd_q <= {AW{1'b0}};
      fl_wr_q <= {AW{1'b0}};
      fl_cnt_q <= {(AW + 1) {1'b0}};
      fl_cnt_inc_q <= {{AW{1'b0}}, 1'b1};
      fl_cnt_dec_q <= {(AW + 1) {1'b1}};
      fl_nz_q <= 1'b0;
    end else begin
      if (fl_pop_fresh) fl_fresh_q <= fl_fresh_q + {{AW{1'b0}}, 1'b1};
      if (fl_pop_fifo) fl_rd_q <= fl_rd_q + {{(AW - 1) {1'b0}}, 1'b1};
      if (fl_release) fl_wr_q <= fl_wr_q + {{(AW - 1) {1'b0}}, 1'b1};
      if (fl_release && !fl_pop_fifo) begin
        fl_cnt_q <= fl_cnt_inc_q;
        fl_cnt_inc_q <= fl_cnt_inc_q + {{AW{1'b0}}, 1'b1};
        fl_cnt_dec_q <= fl_cnt_q;
        fl_nz_q <= 1'b1;
      end else if (fl_pop_fifo && !fl_release) begin
        fl_cnt_q <= fl_cnt_dec_q;
        fl_cnt_inc_q <= fl_cnt_q;
        fl_cnt_dec_q <= fl_cnt_dec_q - {{AW{1'b0}}, 1'b1};
        fl_nz_q <= (fl_cnt_dec_q != {(AW + 1) {1'b0}});
      end
    end
  end

  // Return rows. The returned row is written into the FIFO a cycle later from
  // a register, which keeps the late release off the wide array write, and
  // an alloc of that entry in between takes the row from the register.
  reg fl_pend_q;
  reg [AW-1:0] fl_pend_at_q;
  reg [AW-1:0] fl_pend_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fl_pend_q <= 1'b0;
    else fl_pend_q <= fl_release;
  end

  always @(posedge clk) begin
    fl_pend_at_q  <= fl_wr_q;
    fl_pend_row_q <= fl_release_row;
    if (fl_pend_q) fl_fifo_q[fl_pend_at_q] <= fl_pend_row_q;
  end

  wire [AW-1:0] fl_fifo_head = (fl_pend_q && (fl_pend_at_q == fl_rd_q)) ? fl_pend_row_q :
      fl_fifo_q[fl_rd_q];

  assign fl_has_free = fl_use_fifo || fl_fresh_left;
  assign fl_alloc_row = fl_use_fifo ? fl_fifo_head : fl_fresh_q[AW-1:0];
  assign fl_count = (DEPTH_N - fl_fresh_q) + fl_cnt_q;

endmodule
