// Transmit row store slot map

module tbl_tx_slot_map #(
    parameter integer NSRC = 20,
    parameter integer DEPTH = 16,
    parameter integer SLOT_W = 4,
    parameter integer NB = 8,
    parameter integer BANK_W = 3,
    parameter integer AW = 6
) (
    // The map holds no state. It takes the clock and reset so that, laid out
    // alone, its paths are timed against the port budgets of the build.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire clk,
    input wire rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NSRC*SLOT_W-1:0] even_slot,
    input wire [NSRC*SLOT_W-1:0] odd_slot,
    input wire [NSRC*SLOT_W-1:0] head_slot,
    input wire [NSRC*SLOT_W-1:0] next_slot,
    input wire [NSRC*SLOT_W-1:0] next2_slot,
    output wire [NSRC*BANK_W-1:0] even_bank,
    output wire [NSRC*AW-1:0] even_addr,
    output wire [NSRC*BANK_W-1:0] odd_bank,
    output wire [NSRC*AW-1:0] odd_addr,
    output wire [NSRC*BANK_W-1:0] head_bank,
    output wire [NSRC*AW-1:0] head_addr,
    output wire [NSRC*BANK_W-1:0] next_bank,
    output wire [NSRC*AW-1:0] next_addr,
    output wire [NSRC*BANK_W-1:0] next2_bank,
    output wire [NSRC*AW-1:0] next2_addr
);

  localparam integer BANK_ROWS = DEPTH / NB;
  localparam integer ROW_PAD = AW - SLOT_W + BANK_W;

  // Row slot s of source q sits in bank (s + q) mod NB at row q * BANK_ROWS + s / NB,
  // so consecutive rows of a source fall in different banks
  genvar gs;
  generate
    for (gs = 0; gs < NSRC; gs = gs + 1) begin : g_src
      localparam integer BASE = gs * BANK_ROWS;
      localparam integer OFFSET = gs % NB;
      localparam [AW-1:0] SRC_BASE = BASE[AW-1:0];
      localparam [BANK_W-1:0] SRC_OFFSET = OFFSET[BANK_W-1:0];

      wire [SLOT_W-1:0] even = even_slot[SLOT_W*gs+:SLOT_W];
      wire [SLOT_W-1:0] odd = odd_slot[SLOT_W*gs+:SLOT_W];
      wire [SLOT_W-1:0] head = head_slot[SLOT_W*gs+:SLOT_W];
      wire [SLOT_W-1:0] next = next_slot[SLOT_W*gs+:SLOT_W];
      wire [SLOT_W-1:0] next2 = next2_slot[SLOT_W*gs+:SLOT_W];

      // Place the staged even and odd slots
      assign even_bank[BANK_W*gs+:BANK_W] = even[BANK_W-1:0] + SRC_OFFSET;
      assign odd_bank[BANK_W*gs+:BANK_W] = odd[BANK_W-1:0] + SRC_OFFSET;
      assign even_addr[AW*gs+:AW] = SRC_BASE + {{ROW_PAD{1'b0}}, even[SLOT_W-1:BANK_W]};
      assign odd_addr[AW*gs+:AW] = SRC_BASE + {{ROW_PAD{1'b0}}, odd[SLOT_W-1:BANK_W]};

      // Place the rows the aligner reads next
      assign head_bank[BANK_W*gs+:BANK_W] = head[BANK_W-1:0] + SRC_OFFSET;
      assign head_addr[AW*gs+:AW] = SRC_BASE + {{ROW_PAD{1'b0}}, head[SLOT_W-1:BANK_W]};
      assign next_bank[BANK_W*gs+:BANK_W] = next[BANK_W-1:0] + SRC_OFFSET;
      assign next_addr[AW*gs+:AW] = SRC_BASE + {{ROW_PAD{1'b0}}, next[SLOT_W-1:BANK_W]};
      assign next2_bank[BANK_W*gs+:BANK_W] = next2[BANK_W-1:0] + SRC_OFFSET;
      assign next2_addr[AW*gs+:AW] = SRC_BASE + {{ROW_PAD{1'b0}}, next2[SLOT_W-1:BANK_W]};
    end
  endgenerate

endmodule
