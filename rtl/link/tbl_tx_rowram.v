// Transmit source row store

module tbl_tx_rowram #(
    parameter integer NSRC = 20,
    parameter integer NB = 4,
    parameter integer BANK_W = 2,
    parameter integer DEPTH = 60,
    parameter integer AW = 6
) (
    input wire clk,
    input wire rst_n,

    // Staged rows of the source queues, lane 2q+p of source q for the banks of parity p
    input wire [2*NSRC-1:0] st_valid,
    input wire [2*NSRC*1024-1:0] st_row,
    input wire [2*NSRC*BANK_W-1:0] st_bank,
    input wire [2*NSRC*AW-1:0] st_addr,
    output reg [2*NSRC-1:0] st_take,

    // Row fetches of the aligner
    input wire [NB-1:0] rd_busy,
    input wire rd_a_en,
    input wire [BANK_W-1:0] rd_a_bank,
    input wire [AW-1:0] rd_a_addr,
    input wire rd_b_en,
    input wire [BANK_W-1:0] rd_b_bank,
    input wire [AW-1:0] rd_b_addr,
    input wire rd_c_en,
    input wire [BANK_W-1:0] rd_c_bank,
    input wire [AW-1:0] rd_c_addr,
    output wire [1023:0] rd_a_row,
    output wire [1023:0] rd_b_row,
    output wire [1023:0] rd_c_row
);

  // Lowest set bit, log-depth
  function automatic [NSRC-1:0] first_one;
    input [NSRC-1:0] vec;
    reg [NSRC-1:0] below;
    integer d;
    begin
      below = vec;
      for (d = 1; d < NSRC; d = d * 2) below = below | (below << d);
      first_one = vec & ~(below << 1);
    end
  endfunction

  // Pick one staged row per bank, round robin from the last winner, in every bank
  // that no fetch reads in this cycle. Every candidate of a bank waits on the same
  // busy bit, so the bit is applied after the pick and stays off the search, and
  // the row and address gather use the pick before it. A source offers a bank
  // at most one row, from the lane of the bank's parity.
  reg [NSRC-1:0] last_q[0:NB-1];
  reg [NSRC-1:0] wr_sel[0:NB-1];
  reg [NSRC-1:0] wr_pick[0:NB-1];
  reg [NB-1:0] wr_bank;
  reg [NSRC-1:0] wr_cand;
  reg [NSRC-1:0] wr_after;
  reg [NSRC-1:0] wr_upto;
  integer b, s, d;
  always @(*) begin
    st_take = {2 * NSRC{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      for (s = 0; s < NSRC; s = s + 1)
      wr_cand[s] = st_valid[2*s+b%2] && st_bank[BANK_W*(2*s+b%2)+:BANK_W] == b[BANK_W-1:0];
      wr_upto = last_q[b];
      for (d = 1; d < NSRC; d = d * 2) wr_upto = wr_upto | (wr_upto << d);
      wr_after   = wr_cand & ~wr_upto;
      wr_sel[b]  = (|wr_after) ? first_one(wr_after) : first_one(wr_cand);
      wr_pick[b] = wr_sel[b] & {NSRC{~rd_busy[b]}};
      wr_bank[b] = (|wr_cand) & ~rd_busy[b];
      for (s = 0; s < NSRC; s = s + 1) st_take[2*s+b%2] = st_take[2*s+b%2] | wr_pick[b][s];
    end
  end

  integer r;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NB; r = r + 1) last_q[r] <= {NSRC{1'b0}};
    end else begin
      for (r = 0; r < NB; r = r + 1) if (wr_bank[r]) last_q[r] <= wr_sel[r];
    end
  end

  // Gather the write of each bank
  reg [1023:0] wr_row [0:NB-1];
  reg [AW-1:0] wr_addr[0:NB-1];
  integer gb, gs;
  always @(*) begin
    for (gb = 0; gb < NB; gb = gb + 1) begin
      wr_row[gb]  = {1024{1'b0}};
      wr_addr[gb] = {AW{1'b0}};
      for (gs = 0; gs < NSRC; gs = gs + 1) begin
        if (wr_sel[gb][gs]) begin
          wr_row[gb]  = wr_row[gb] | st_row[1024*(2*gs+gb%2)+:1024];
          wr_addr[gb] = wr_addr[gb] | st_addr[AW*(2*gs+gb%2)+:AW];
        end
      end
    end
  end

  // Banks
  wire [NB*1024-1:0] bank_rdata;
  genvar gk;
  generate
    for (gk = 0; gk < NB; gk = gk + 1) begin : g_bank
      wire read_a = rd_a_en && rd_a_bank == gk;
      wire read_b = rd_b_en && rd_b_bank == gk;
      wire read_c = rd_c_en && rd_c_bank == gk;
      wire write = wr_bank[gk];
      wire [AW-1:0] addr = read_a ? rd_a_addr :
          (read_b ? rd_b_addr : (read_c ? rd_c_addr : wr_addr[gk]));

      tbl_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(1024),
          .AW   (AW)
      ) u_ram (
          .clk  (clk),
          .ce   (read_a | read_b | read_c | write),
          .we   (write),
          .addr (addr),
          .wdata(wr_row[gk]),
          .rdata(bank_rdata[1024*gk+:1024])
      );
    end
  endgenerate

  // Select the fetched rows by the banks of the last fetch
  reg [BANK_W-1:0] a_bank_q, b_bank_q, c_bank_q;
  always @(posedge clk) begin
    if (rd_a_en) a_bank_q <= rd_a_bank;
    if (rd_b_en) b_bank_q <= rd_b_bank;
    if (rd_c_en) c_bank_q <= rd_c_bank;
  end

  assign rd_a_row = bank_rdata[1024*a_bank_q+:1024];
  assign rd_b_row = bank_rdata[1024*b_bank_q+:1024];
  assign rd_c_row = bank_rdata[1024*c_bank_q+:1024];

endmodule
