// Transmit flit packer

module tbl_tx_packer #(
    parameter integer NSRC = 20,
    parameter [NSRC*3-1:0] SRC_VC = {NSRC{3'd0}},
    parameter [NSRC*2-1:0] SRC_PORT = {NSRC{2'd0}},
    parameter integer KEEP_OPEN_MSG = 0,
    parameter integer GRANT_LEAD_ROWS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire [NSRC-1:0] src_valid,
    output wire [NSRC-1:0] src_ready,
    input wire [NSRC*1024-1:0] src_row,
    input wire [NSRC*4-1:0] src_nslots,
    input wire [NSRC*8-1:0] src_hdr,
    input wire [NSRC-1:0] src_eom,
    input wire [63:0] cfg_vc_weight,
    input wire [31:0] cfg_port_weight,
    input wire [103:0] cfg_vc_cap,
    input wire [103:0] trk_res_avail,
    input wire [103:0] trk_sh_used,
    input wire [12:0] trk_sh_avail,
    output wire [1:0] pk_debit_valid,
    output wire [5:0] pk_debit_vc,
    output wire [1:0] pk_debit_pool,
    output wire [9:0] pk_debit_cnt,
    output wire pk_flit_valid,
    input wire pk_flit_ready,
    output wire [2047:0] pk_flit_data,
    output wire [29:0] pk_flit_kinds
);

  // The shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SRC_W = (NSRC > 1) ? $clog2(NSRC) : 1;
  // Sixteen rows per source rather than the six that one source at link rate needs.
  // Under saturation a weight-4 source must hold most of its quantum as complete
  // ungranted messages beside the rows already granted, or the weights do not hold.
  localparam integer SQ_DEPTH = TBL_SQ_ROWS;
  localparam integer SLOT_W = $clog2(SQ_DEPTH);
  localparam integer NB = TBL_SQ_BANKS;
  localparam integer BANK_W = $clog2(NB);
  localparam integer BANK_ROWS = SQ_DEPTH / NB;
  localparam integer RAM_DEPTH = NSRC * BANK_ROWS;
  localparam integer AW = $clog2(RAM_DEPTH);

  wire [NSRC-1:0] desc_head_valid;
  wire [NSRC*5-1:0] desc_head_slots;
  wire [NSRC*5-1:0] desc_head_charge;
  wire [NSRC*2-1:0] desc_head_rows;
  wire [NSRC*4-1:0] desc_head_last;
  wire [NSRC-1:0] desc_next_valid;
  wire [NSRC*5-1:0] desc_next_slots;
  wire [NSRC*5-1:0] desc_next_charge;
  wire [NSRC*2-1:0] desc_next_rows;
  wire [NSRC*4-1:0] desc_next_last;
  wire [NSRC-1:0] desc_next2_valid;
  wire [NSRC*5-1:0] desc_next2_slots;
  wire [NSRC-1:0] desc_pop;

  wire [NSRC*16-1:0] head_kinds;
  wire [NSRC*16-1:0] next_kinds;
  wire [NSRC*16-1:0] next2_kinds;
  wire [NSRC*2-1:0] rd_pop;

  wire [2*NSRC-1:0] st_valid;
  wire [2*NSRC*1024-1:0] st_row;
  wire [2*NSRC-1:0] st_take;
  wire [2*NSRC*BANK_W-1:0] st_bank;
  wire [2*NSRC*AW-1:0] st_addr;
  wire [NSRC*BANK_W-1:0] head_bank;
  wire [NSRC*AW-1:0] head_addr;
  wire [NSRC*BANK_W-1:0] next_bank;
  wire [NSRC*AW-1:0] next_addr;
  wire [NSRC*BANK_W-1:0] next2_bank;
  wire [NSRC*AW-1:0] next2_addr;

  wire [NB-1:0] rd_busy;
  wire rd_a_en;
  wire [BANK_W-1:0] rd_a_bank;
  wire [AW-1:0] rd_a_addr;
  wire rd_b_en;
  wire [BANK_W-1:0] rd_b_bank;
  wire [AW-1:0] rd_b_addr;
  wire rd_c_en;
  wire [BANK_W-1:0] rd_c_bank;
  wire [AW-1:0] rd_c_addr;
  wire [1023:0] rd_a_row;
  wire [1023:0] rd_b_row;
  wire [1023:0] rd_c_row;

  wire [1:0] gnt_valid;
  wire [2*SRC_W-1:0] gnt_src;
  wire [5:0] gnt_vc;
  wire [1:0] gnt_pool;
  wire [9:0] gnt_slots;
  wire [3:0] gnt_rows;
  wire [7:0] gnt_last;
  wire grant_room;
  wire lead_short;
  wire [NSRC-1:0] desc_open;

  // The row store takes staged rows in two lanes per source, lane 0 for the
  // even banks and lane 1 for the odd ones. An even slot of source q is in a
  // bank of the parity of q.
  wire [NSRC*SLOT_W-1:0] even_slot;
  wire [NSRC*SLOT_W-1:0] odd_slot;
  wire [NSRC*SLOT_W-1:0] head_slot;
  wire [NSRC*SLOT_W-1:0] next_slot;
  wire [NSRC*SLOT_W-1:0] next2_slot;
  wire [NSRC*BANK_W-1:0] even_bank;
  wire [NSRC*AW-1:0] even_addr;
  wire [NSRC*BANK_W-1:0] odd_bank;
  wire [NSRC*AW-1:0] odd_addr;

  // Source queues
  genvar gs;
  generate
    for (gs = 0; gs < NSRC; gs = gs + 1) begin : g_srcq
      wire [1:0] slot_valid;
      wire [1:0] slot_take;
      wire [1023:0] even_row;
      wire [1023:0] odd_row;
      localparam integer EVEN_LANE = 2 * gs + gs % 2;
      localparam integer ODD_LANE = 2 * gs + 1 - gs % 2;

      // Route the even and odd slots to the lanes of their banks
      assign st_valid[EVEN_LANE] = slot_valid[0];
      assign st_valid[ODD_LANE] = slot_valid[1];
      assign st_row[1024*EVEN_LANE+:1024] = even_row;
      assign st_row[1024*ODD_LANE+:1024] = odd_row;
      assign st_bank[BANK_W*EVEN_LANE+:BANK_W] = even_bank[BANK_W*gs+:BANK_W];
      assign st_bank[BANK_W*ODD_LANE+:BANK_W] = odd_bank[BANK_W*gs+:BANK_W];
      assign st_addr[AW*EVEN_LANE+:AW] = even_addr[AW*gs+:AW];
      assign st_addr[AW*ODD_LANE+:AW] = odd_addr[AW*gs+:AW];
      assign slot_take = {st_take[ODD_LANE], st_take[EVEN_LANE]};

      tbl_tx_srcq #(
          .DEPTH        (SQ_DEPTH),
          .SLOT_W       (SLOT_W),
          .KEEP_OPEN_MSG(KEEP_OPEN_MSG)
      ) u_srcq (
          .clk             (clk),
          .rst_n           (rst_n),
          .flush           (lc_flush),
          .wr_valid        (src_valid[gs]),
          .wr_ready        (src_ready[gs]),
          .wr_row          (src_row[1024*gs+:1024]),
          .wr_nslots       (src_nslots[4*gs+:4]),
          .wr_hdr          (src_hdr[8*gs+:8]),
          .wr_eom          (src_eom[gs]),
          .st_valid        (slot_valid),
          .st_even_row     (even_row),
          .st_odd_row      (odd_row),
          .st_even_slot    (even_slot[SLOT_W*gs+:SLOT_W]),
          .st_odd_slot     (odd_slot[SLOT_W*gs+:SLOT_W]),
          .st_take         (slot_take),
          .rd_pop          (rd_pop[2*gs+:2]),
          .rd_head_slot    (head_slot[SLOT_W*gs+:SLOT_W]),
          .rd_head_kinds   (head_kinds[16*gs+:16]),
          .rd_next_slot    (next_slot[SLOT_W*gs+:SLOT_W]),
          .rd_next_kinds   (next_kinds[16*gs+:16]),
          .rd_next2_slot   (next2_slot[SLOT_W*gs+:SLOT_W]),
          .rd_next2_kinds  (next2_kinds[16*gs+:16]),
          .desc_pop        (desc_pop[gs]),
          .desc_head_valid (desc_head_valid[gs]),
          .desc_head_slots (desc_head_slots[5*gs+:5]),
          .desc_head_charge(desc_head_charge[5*gs+:5]),
          .desc_head_rows  (desc_head_rows[2*gs+:2]),
          .desc_head_last  (desc_head_last[4*gs+:4]),
          .desc_next_valid (desc_next_valid[gs]),
          .desc_next_slots (desc_next_slots[5*gs+:5]),
          .desc_next_charge(desc_next_charge[5*gs+:5]),
          .desc_next_rows  (desc_next_rows[2*gs+:2]),
          .desc_next_last  (desc_next_last[4*gs+:4]),
          .desc_next2_valid(desc_next2_valid[gs]),
          .desc_next2_slots(desc_next2_slots[5*gs+:5]),
          .desc_open       (desc_open[gs])
      );
    end
  endgenerate

  // Slot map
  tbl_tx_slot_map #(
      .NSRC  (NSRC),
      .DEPTH (SQ_DEPTH),
      .SLOT_W(SLOT_W),
      .NB    (NB),
      .BANK_W(BANK_W),
      .AW    (AW)
  ) u_slot_map (
      .clk       (clk),
      .rst_n     (rst_n),
      .even_slot (even_slot),
      .odd_slot  (odd_slot),
      .head_slot (head_slot),
      .next_slot (next_slot),
      .next2_slot(next2_slot),
      .even_bank (even_bank),
      .even_addr (even_addr),
      .odd_bank  (odd_bank),
      .odd_addr  (odd_addr),
      .head_bank (head_bank),
      .head_addr (head_addr),
      .next_bank (next_bank),
      .next_addr (next_addr),
      .next2_bank(next2_bank),
      .next2_addr(next2_addr)
  );

  // Row store
  tbl_tx_rowram #(
      .NSRC  (NSRC),
      .NB    (NB),
      .BANK_W(BANK_W),
      .DEPTH (RAM_DEPTH),
      .AW    (AW)
  ) u_rowram (
      .clk      (clk),
      .rst_n    (rst_n),
      .st_valid (st_valid),
      .st_row   (st_row),
      .st_bank  (st_bank),
      .st_addr  (st_addr),
      .st_take  (st_take),
      .rd_busy  (rd_busy),
      .rd_a_en  (rd_a_en),
      .rd_a_bank(rd_a_bank),
      .rd_a_addr(rd_a_addr),
      .rd_b_en  (rd_b_en),
      .rd_b_bank(rd_b_bank),
      .rd_b_addr(rd_b_addr),
      .rd_c_en  (rd_c_en),
      .rd_c_bank(rd_c_bank),
      .rd_c_addr(rd_c_addr),
      .rd_a_row (rd_a_row),
      .rd_b_row (rd_b_row),
      .rd_c_row (rd_c_row)
  );

  // Credit check and arbitration
  tbl_tx_arb #(
      .NSRC    (NSRC),
      .SRC_VC  (SRC_VC),
      .SRC_PORT(SRC_PORT),
      .SRC_W   (SRC_W)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_up           (lc_up),
      .lc_flush        (lc_flush),
      .grant_room      (grant_room),
      .lead_short      (lead_short),
      .desc_head_valid (desc_head_valid),
      .desc_head_slots (desc_head_slots),
      .desc_head_charge(desc_head_charge),
      .desc_head_rows  (desc_head_rows),
      .desc_head_last  (desc_head_last),
      .desc_next_valid (desc_next_valid),
      .desc_next_slots (desc_next_slots),
      .desc_next_charge(desc_next_charge),
      .desc_next_rows  (desc_next_rows),
      .desc_next_last  (desc_next_last),
      .desc_next2_valid(desc_next2_valid),
      .desc_next2_slots(desc_next2_slots),
      .desc_open       (desc_open),
      .desc_pop        (desc_pop),
      .cfg_vc_weight   (cfg_vc_weight),
      .cfg_port_weight (cfg_port_weight),
      .cfg_vc_cap      (cfg_vc_cap),
      .trk_res_avail   (trk_res_avail),
      .trk_sh_used     (trk_sh_used),
      .trk_sh_avail    (trk_sh_avail),
      .gnt_valid_q     (gnt_valid),
      .gnt_src_q       (gnt_src),
      .gnt_vc_q        (gnt_vc),
      .gnt_pool_q      (gnt_pool),
      .gnt_slots_q     (gnt_slots),
      .gnt_rows_q      (gnt_rows),
      .gnt_last_q      (gnt_last)
  );

  // Debit the tracker in the grant cycle
  assign pk_debit_vc   = gnt_vc;
  assign pk_debit_pool = gnt_pool;
  assign pk_debit_cnt  = gnt_slots;

  tbl_tx_debit_gate u_debit_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (lc_flush),
      .gnt_valid     (gnt_valid),
      .pk_debit_valid(pk_debit_valid)
  );

  // Slot aligner
  tbl_tx_align #(
      .NSRC           (NSRC),
      .SRC_W          (SRC_W),
      .NB             (NB),
      .BANK_W         (BANK_W),
      .AW             (AW),
      .GRANT_LEAD_ROWS(GRANT_LEAD_ROWS)
  ) u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (lc_flush),
      .gnt_valid    (gnt_valid),
      .gnt_src      (gnt_src),
      .gnt_pool     (gnt_pool),
      .gnt_rows     (gnt_rows),
      .gnt_last     (gnt_last),
      .grant_room   (grant_room),
      .lead_short   (lead_short),
      .head_bank    (head_bank),
      .head_addr    (head_addr),
      .head_kinds   (head_kinds),
      .next_bank    (next_bank),
      .next_addr    (next_addr),
      .next_kinds   (next_kinds),
      .next2_bank   (next2_bank),
      .next2_addr   (next2_addr),
      .next2_kinds  (next2_kinds),
      .rd_pop       (rd_pop),
      .rd_busy      (rd_busy),
      .rd_a_en      (rd_a_en),
      .rd_a_bank    (rd_a_bank),
      .rd_a_addr    (rd_a_addr),
      .rd_b_en      (rd_b_en),
      .rd_b_bank    (rd_b_bank),
      .rd_b_addr    (rd_b_addr),
      .rd_c_en      (rd_c_en),
      .rd_c_bank    (rd_c_bank),
      .rd_c_addr    (rd_c_addr),
      .rd_a_row     (rd_a_row),
      .rd_b_row     (rd_b_row),
      .rd_c_row     (rd_c_row),
      .pk_flit_valid(pk_flit_valid),
      .pk_flit_ready(pk_flit_ready),
      .pk_flit_data (pk_flit_data),
      .pk_flit_kinds(pk_flit_kinds)
  );

endmodule
