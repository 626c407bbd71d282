// Transmit slot aligner

module tbl_tx_align #(
    parameter integer NSRC = 20,
    parameter integer SRC_W = 5,
    parameter integer GQ_DEPTH = 16,
    parameter integer NB = 4,
    parameter integer BANK_W = 2,
    parameter integer AW = 6,
    parameter integer GRANT_LEAD_ROWS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Grants from the arbiter
    input wire [1:0] gnt_valid,
    input wire [2*SRC_W-1:0] gnt_src,
    input wire [1:0] gnt_pool,
    input wire [3:0] gnt_rows,
    input wire [7:0] gnt_last,
    output wire grant_room,
    output reg lead_short,

    // Oldest three rows of each source queue
    input wire [NSRC*BANK_W-1:0] head_bank,
    input wire [NSRC*AW-1:0] head_addr,
    input wire [NSRC*16-1:0] head_kinds,
    input wire [NSRC*BANK_W-1:0] next_bank,
    input wire [NSRC*AW-1:0] next_addr,
    input wire [NSRC*16-1:0] next_kinds,
    input wire [NSRC*BANK_W-1:0] next2_bank,
    input wire [NSRC*AW-1:0] next2_addr,
    input wire [NSRC*16-1:0] next2_kinds,
    output reg [NSRC*2-1:0] rd_pop,

    // Row store reads
    output wire [NB-1:0] rd_busy,
    output wire rd_a_en,
    output wire [BANK_W-1:0] rd_a_bank,
    output wire [AW-1:0] rd_a_addr,
    output wire rd_b_en,
    output wire [BANK_W-1:0] rd_b_bank,
    output wire [AW-1:0] rd_b_addr,
    output wire rd_c_en,
    output wire [BANK_W-1:0] rd_c_bank,
    output wire [AW-1:0] rd_c_addr,
    input wire [1023:0] rd_a_row,
    input wire [1023:0] rd_b_row,
    input wire [1023:0] rd_c_row,

    // Flits to the commit stage
    output wire pk_flit_valid,
    input wire pk_flit_ready,
    output wire [2047:0] pk_flit_data,
    output wire [29:0] pk_flit_kinds
);

  // The shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SW = TBL_SLOT_W;
  localparam integer NP = TBL_PAYLOAD_SLOTS;
  localparam integer ACC = TBL_PK_ACC_SLOTS;
  localparam integer NC = ACC + 3 * TBL_BEAT_SLOTS;
  localparam integer GQ_CNT_W = $clog2(GQ_DEPTH + 1);
  localparam integer GQ_W = NSRC + 7;
  localparam integer LOC_W = BANK_W + AW + 16;
  localparam integer WAIT_W = $clog2(TBL_CLOSE_WAIT + 1);
  localparam [WAIT_W-1:0] WAIT_DONE = TBL_CLOSE_WAIT[WAIT_W-1:0];
  localparam integer ROOM_ENTRIES = GQ_DEPTH - 4;
  localparam [GQ_CNT_W-1:0] ROOM_MAX = ROOM_ENTRIES[GQ_CNT_W-1:0];
  localparam [5:0] FLIT_SLOTS = NP[5:0];
  localparam [5:0] ACC_SLOTS = ACC[5:0];
  localparam [5:0] TAKE_MAX = ACC_SLOTS + FLIT_SLOTS;
  localparam [5:0] PEND_ROWS_MAX = GRANT_LEAD_ROWS[5:0];

  // Keep sources one-hot in the grant queue so the row select needs no decode
  function automatic [NSRC-1:0] src_onehot;
    input [SRC_W-1:0] src;
    integer i;
    begin
      for (i = 0; i < NSRC; i = i + 1) src_onehot[i] = src == i[SRC_W-1:0];
    end
  endfunction

  wire [GQ_W-1:0] gq_new0 = {
    gnt_pool[0], gnt_last[3:0], gnt_rows[1:0], src_onehot(gnt_src[0+:SRC_W])
  };
  wire [GQ_W-1:0] gq_new1 = {
    gnt_pool[1], gnt_last[7:4], gnt_rows[3:2], src_onehot(gnt_src[SRC_W+:SRC_W])
  };
  wire [1:0] gq_push = {1'b0, gnt_valid[0]} + {1'b0, gnt_valid[1]};

  // Grant queue that shifts on every pop, so the three oldest grants sit in fixed
  // registers and the row select starts from flops
  reg [GQ_DEPTH*GQ_W-1:0] gq_q;
  reg [GQ_DEPTH*GQ_W-1:0] gq_d;
  reg [GQ_CNT_W-1:0] gq_count_q;
  reg [1:0] gq_pop;
  wire [GQ_CNT_W-1:0] gq_kept = gq_count_q - {{(GQ_CNT_W - 2) {1'b0}}, gq_pop};

  // Build the next queue for each pop count, new grants included, and choose
  // by the pop count last, because the fetch decides it late in the cycle
  reg [4*GQ_DEPTH*GQ_W-1:0] gq_next;
  reg [GQ_CNT_W-1:0] gq_at0, gq_at1;
  integer qe, qp;
  always @(*) begin
    for (qp = 0; qp < 4; qp = qp + 1) begin
      gq_at0 = gq_count_q - qp[GQ_CNT_W-1:0];
      gq_at1 = gq_at0 + {{(GQ_CNT_W - 1) {1'b0}}, gnt_valid[0]};
      for (qe = 0; qe < GQ_DEPTH; qe = qe + 1) begin
        gq_next[GQ_W*(GQ_DEPTH*qp+qe)+:GQ_W] = (qe + qp < GQ_DEPTH) ?
            gq_q[GQ_W*((qe+qp)%GQ_DEPTH)+:GQ_W] : {GQ_W{1'b0}};
        if (gnt_valid[0] && gq_at0 == qe[GQ_CNT_W-1:0])
          gq_next[GQ_W*(GQ_DEPTH*qp+qe)+:GQ_W] = gq_new0;
        if (gnt_valid[1] && gq_at1 == qe[GQ_CNT_W-1:0])
          gq_next[GQ_W*(GQ_DEPTH*qp+qe)+:GQ_W] = gq_new1;
      end
    end
    gq_d = gq_next[GQ_W*GQ_DEPTH*gq_pop+:GQ_W*GQ_DEPTH];
  end

  always @(posedge clk) begin
    gq_q <= gq_d;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gq_count_q <= {GQ_CNT_W{1'b0}};
    end else if (flush) begin
      gq_count_q <= {GQ_CNT_W{1'b0}};
    end else begin
      gq_count_q <= gq_kept + {{(GQ_CNT_W - 2) {1'b0}}, gq_push};
    end
  end

  // Split the three oldest grants into their fields
  wire [GQ_W-1:0] gq_e0 = gq_q[0+:GQ_W];
  wire [GQ_W-1:0] gq_e1 = gq_q[GQ_W+:GQ_W];
  wire [GQ_W-1:0] gq_e2 = gq_q[2*GQ_W+:GQ_W];
  wire [NSRC-1:0] e0_src = gq_e0[NSRC-1:0];
  wire [1:0] e0_rows = gq_e0[NSRC+:2];
  wire [3:0] e0_last = gq_e0[NSRC+2+:4];
  wire e0_pool = gq_e0[NSRC+6];
  wire [NSRC-1:0] e1_src = gq_e1[NSRC-1:0];
  wire [1:0] e1_rows = gq_e1[NSRC+:2];
  wire [3:0] e1_last = gq_e1[NSRC+2+:4];
  wire e1_pool = gq_e1[NSRC+6];
  wire [NSRC-1:0] e2_src = gq_e2[NSRC-1:0];
  wire [1:0] e2_rows = gq_e2[NSRC+:2];
  wire [3:0] e2_last = gq_e2[NSRC+2+:4];
  wire e2_pool = gq_e2[NSRC+6];
  wire have0 = gq_count_q != {GQ_CNT_W{1'b0}};
  wire have1 = gq_count_q > 1;
  wire have2 = gq_count_q > 2;

  // Locate the three oldest rows of each grant's source
  reg [LOC_W-1:0] e0_loc1, e0_loc2, e0_loc3;
  reg [LOC_W-1:0] e1_loc1, e1_loc2, e1_loc3;
  reg [LOC_W-1:0] e2_loc1, e2_loc2, e2_loc3;
  reg [LOC_W-1:0] loc1, loc2, loc3;
  integer ms;
  always @(*) begin
    e0_loc1 = {LOC_W{1'b0}};
    e0_loc2 = {LOC_W{1'b0}};
    e0_loc3 = {LOC_W{1'b0}};
    e1_loc1 = {LOC_W{1'b0}};
    e1_loc2 = {LOC_W{1'b0}};
    e1_loc3 = {LOC_W{1'b0}};
    e2_loc1 = {LOC_W{1'b0}};
    e2_loc2 = {LOC_W{1'b0}};
    e2_loc3 = {LOC_W{1'b0}};
    for (ms = 0; ms < NSRC; ms = ms + 1) begin
      loc1 = {head_kinds[16*ms+:16], head_addr[AW*ms+:AW], head_bank[BANK_W*ms+:BANK_W]};
      loc2 = {next_kinds[16*ms+:16], next_addr[AW*ms+:AW], next_bank[BANK_W*ms+:BANK_W]};
      loc3 = {next2_kinds[16*ms+:16], next2_addr[AW*ms+:AW], next2_bank[BANK_W*ms+:BANK_W]};
      if (e0_src[ms]) begin
        e0_loc1 = e0_loc1 | loc1;
        e0_loc2 = e0_loc2 | loc2;
        e0_loc3 = e0_loc3 | loc3;
      end
      if (e1_src[ms]) begin
        e1_loc1 = e1_loc1 | loc1;
        e1_loc2 = e1_loc2 | loc2;
        e1_loc3 = e1_loc3 | loc3;
      end
      if (e2_src[ms]) begin
        e2_loc1 = e2_loc1 | loc1;
        e2_loc2 = e2_loc2 | loc2;
        e2_loc3 = e2_loc3 | loc3;
      end
    end
  end

  // Fetch up to three rows in grant order. Row A is the next row of the oldest
  // grant, and rows B and C follow it through the next two grants.
  reg [1:0] row_idx_q;
  reg fetch_valid_q;
  wire pack_take;

  wire same01 = |(e0_src & e1_src);
  wire same02 = |(e0_src & e2_src);
  wire same12 = |(e1_src & e2_src);
  wire [1:0] left0 = e0_rows - row_idx_q;

  wire a_last = left0 == 2'd1;
  wire [3:0] a_n = a_last ? e0_last : 4'd8;

  // Row B is the next row of the oldest grant or the first of the second
  wire b_in0 = ~a_last;
  wire b_want = b_in0 | have1;
  wire b_last = b_in0 ? (left0 == 2'd2) : (e1_rows == 2'd1);
  wire [3:0] b_n = b_last ? (b_in0 ? e0_last : e1_last) : 4'd8;
  wire [1:0] b_idx = b_in0 ? row_idx_q + 2'd1 : 2'd0;
  wire b_pool = b_in0 ? e0_pool : e1_pool;
  wire [NSRC-1:0] b_src = b_in0 ? e0_src : e1_src;
  wire [LOC_W-1:0] b_loc = (b_in0 | same01) ? e0_loc2 : e1_loc1;

  // Row C is the next row after row B, counted in its own source
  reg c_want, c_last;
  reg [3:0] c_n;
  reg [1:0] c_idx;
  reg c_pool;
  reg [NSRC-1:0] c_src;
  reg [LOC_W-1:0] c_loc;
  always @(*) begin
    if (left0 == 2'd3) begin
      c_want = 1'b1;
      c_last = 1'b1;
      c_n    = e0_last;
      c_idx  = 2'd2;
      c_pool = e0_pool;
      c_src  = e0_src;
      c_loc  = e0_loc3;
    end else if (left0 == 2'd2 || e1_rows != 2'd1) begin
      c_want = have1;
      c_idx  = (left0 == 2'd2) ? 2'd0 : 2'd1;
      c_last = e1_rows == c_idx + 2'd1;
      c_n    = c_last ? e1_last : 4'd8;
      c_pool = e1_pool;
      c_src  = e1_src;
      // Rows of the oldest grant fetched ahead of row C come from the same source
      if (same01) c_loc = e1_loc3;
      else if (c_idx[0]) c_loc = e1_loc2;
      else c_loc = e1_loc1;
    end else begin
      c_want = have2;
      c_idx  = 2'd0;
      c_last = e2_rows == 2'd1;
      c_n    = c_last ? e2_last : 4'd8;
      c_pool = e2_pool;
      c_src  = e2_src;
      case ({
        same02, same12
      })
        2'b00:   c_loc = e2_loc1;
        2'b11:   c_loc = e2_loc3;
        default: c_loc = e2_loc2;
      endcase
    end
  end

  wire [BANK_W-1:0] a_bank = e0_loc1[0+:BANK_W];
  wire [AW-1:0] a_addr = e0_loc1[BANK_W+:AW];
  wire [15:0] sel_a_kinds = e0_loc1[BANK_W+AW+:16];
  wire [BANK_W-1:0] b_bank = b_loc[0+:BANK_W];
  wire [AW-1:0] b_addr = b_loc[BANK_W+:AW];
  wire [15:0] sel_b_kinds = b_loc[BANK_W+AW+:16];
  wire [BANK_W-1:0] c_bank = c_loc[0+:BANK_W];
  wire [AW-1:0] c_addr = c_loc[BANK_W+:AW];
  wire [15:0] sel_c_kinds = c_loc[BANK_W+AW+:16];

  // Consecutive rows of a source sit in different banks. Rows of different
  // sources may share one, and the later row then waits for the next fetch.
  wire b_valid = b_want & (b_bank != a_bank);
  wire c_valid = b_valid & c_want & (c_bank != a_bank) & (c_bank != b_bank);
  wire fetch_load = ~fetch_valid_q | pack_take;
  wire fetch_go = have0 & fetch_load;

  // Leave the other banks to staged writes. The bank choice is early and the
  // fetch decision late, so each bank's busy bit is one AND behind the fetch.
  reg [NB-1:0] busy;
  integer bb;
  always @(*) begin
    for (bb = 0; bb < NB; bb = bb + 1)
    busy[bb] = fetch_go & ((a_bank == bb[BANK_W-1:0]) | (b_valid & (b_bank == bb[BANK_W-1:0])) |
                           (c_valid & (c_bank == bb[BANK_W-1:0])));
  end

  assign rd_busy   = busy;
  assign rd_a_en   = fetch_go;
  assign rd_a_bank = a_bank;
  assign rd_a_addr = a_addr;
  assign rd_b_en   = fetch_go & b_valid;
  assign rd_b_bank = b_bank;
  assign rd_b_addr = b_addr;
  assign rd_c_en   = fetch_go & c_valid;
  assign rd_c_bank = c_bank;
  assign rd_c_addr = c_addr;

  // Advance the grant queue by the grants whose last row is fetched, and the
  // row index past the last fetched row
  reg [1:0] row_idx_d;
  always @(*) begin
    gq_pop = 2'd0;
    row_idx_d = row_idx_q;
    if (fetch_go) begin
      gq_pop = {1'b0, a_last} + {1'b0, b_valid & b_last} + {1'b0, c_valid & c_last};
      if (c_valid) row_idx_d = c_last ? 2'd0 : c_idx + 2'd1;
      else if (b_valid) row_idx_d = b_last ? 2'd0 : b_idx + 2'd1;
      else row_idx_d = a_last ? 2'd0 : row_idx_q + 2'd1;
    end
  end

  // Count granted rows not yet fetched
  reg [5:0] pend_rows_q;
  wire [5:0] pend_add = (gnt_valid[0] ? {4'd0, gnt_rows[1:0]} : 6'd0) +
      (gnt_valid[1] ? {4'd0, gnt_rows[3:2]} : 6'd0);
  wire [5:0] pend_sub = fetch_go ? {4'd0, 1'b0, 1'b1} + {5'd0, b_valid} + {5'd0, c_valid} : 6'd0;

  wire [5:0] pend_rows_d = pend_rows_q + pend_add - pend_sub;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_rows_q <= 6'd0;
    else if (flush) pend_rows_q <= 6'd0;
    else pend_rows_q <= pend_rows_d;
  end

  // Call the lead short at one granted row or less, when the arbiter may take
  // its second grant from any source
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lead_short <= 1'b1;
    else if (flush) lead_short <= 1'b1;
    else lead_short <= pend_rows_d <= 6'd1;
  end

  // Grant ahead of the fetch by a few rows only. Messages then wait in their
  // source queues rather than here, so the arbiter still sees every source's
  // backlog and the weights hold under saturation. Two grants land in the cycle
  // after a pick and two more may be picked, so the queue keeps room for four.
  assign grant_room = (gq_count_q <= ROOM_MAX) & (pend_rows_q <= PEND_ROWS_MAX);

  // Pop the fetched rows from their source queues
  integer ps;
  always @(*) begin
    for (ps = 0; ps < NSRC; ps = ps + 1) begin
      rd_pop[2*ps+:2] = {1'b0, fetch_go & e0_src[ps]} + {1'b0, fetch_go & b_valid & b_src[ps]} +
          {1'b0, fetch_go & c_valid & c_src[ps]};
    end
  end

  // Count the slots of the rows being read
  wire [5:0] fetch_n = {2'b00, a_n} + (b_valid ? {2'b00, b_n} : 6'd0) +
      (c_valid ? {2'b00, c_n} : 6'd0);

  // Hold the kinds and pool bits of the rows being read
  reg [15:0] fa_kinds_q, fb_kinds_q, fc_kinds_q;
  reg [3:0] fa_n_q, fb_n_q;
  reg [5:0] in_n_q;
  reg fa_pool_q, fb_pool_q, fc_pool_q;

  always @(posedge clk) begin
    if (fetch_go) begin
      fa_kinds_q <= sel_a_kinds;
      fb_kinds_q <= b_valid ? sel_b_kinds : 16'd0;
      fc_kinds_q <= c_valid ? sel_c_kinds : 16'd0;
      fa_pool_q  <= e0_pool;
      fb_pool_q  <= b_pool;
      fc_pool_q  <= c_pool;
    end
  end

  // Keep fetched rows that the pack stage cannot take yet. The bank outputs
  // are valid in the cycle after the read only, because a staged row may be
  // written to the bank while the fetch waits.
  reg held_q;
  reg [1023:0] held_a_q, held_b_q, held_c_q;
  wire hold_now = fetch_valid_q & ~pack_take;

  always @(posedge clk) begin
    if (hold_now && !held_q) begin
      held_a_q <= rd_a_row;
      held_b_q <= rd_b_row;
      held_c_q <= rd_c_row;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else if (flush) held_q <= 1'b0;
    else held_q <= hold_now;
  end

  // Write the pool bit into every header
  reg [1023:0] fa_row, fb_row, fc_row;
  integer hs;
  always @(*) begin
    fa_row = held_q ? held_a_q : rd_a_row;
    fb_row = held_q ? held_b_q : rd_b_row;
    fc_row = held_q ? held_c_q : rd_c_row;
    for (hs = 0; hs < 8; hs = hs + 1) begin
      if (fa_kinds_q[2*hs+:2] == TBL_SK_HDR) fa_row[128*hs+TBL_H_POOL] = fa_pool_q;
      if (fb_kinds_q[2*hs+:2] == TBL_SK_HDR) fb_row[128*hs+TBL_H_POOL] = fb_pool_q;
      if (fc_kinds_q[2*hs+:2] == TBL_SK_HDR) fc_row[128*hs+TBL_H_POOL] = fc_pool_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_idx_q <= 2'd0;
      fetch_valid_q <= 1'b0;
      fa_n_q <= 4'd0;
      fb_n_q <= 4'd0;
      in_n_q <= 6'd0;
    end else if (flush) begin
      row_idx_q <= 2'd0;
      fetch_valid_q <= 1'b0;
      fa_n_q <= 4'd0;
      fb_n_q <= 4'd0;
      in_n_q <= 6'd0;
    end else begin
      row_idx_q <= row_idx_d;
      if (fetch_load) begin
        fetch_valid_q <= fetch_go;
        fa_n_q <= fetch_go ? a_n : 4'd0;
        fb_n_q <= (fetch_go && b_valid) ? b_n : 4'd0;
        in_n_q <= fetch_go ? fetch_n : 6'd0;
      end
    end
  end

  // Append the fetched slots to the open flit. The open flit holds up to ACC
  // slots, so three fetched rows can always be taken once a flit can leave.
  reg [5:0] fill_q;
  reg [ACC*SW-1:0] acc_q;
  reg [2*ACC-1:0] acc_kinds_q;
  reg out_valid_q;
  reg [NP*SW-1:0] out_data_q;
  reg [2*NP-1:0] out_kinds_q;
  reg [WAIT_W-1:0] idle_cnt_q;

  // Compare the fetched slots with the room left beside and behind the open
  // flit, both registered, because the take decides the next fetch
  reg [5:0] room_q, room_emit_q;
  wire can_emit = ~out_valid_q | pk_flit_ready;
  wire [5:0] in_total = fill_q + in_n_q;
  assign pack_take = fetch_valid_q & ((in_n_q <= room_q) | (can_emit & (in_n_q <= room_emit_q)));
  wire idle = ~fetch_valid_q & ~have0 & ~|gnt_valid;
  wire close_go = (idle_cnt_q == WAIT_DONE) & (fill_q != 6'd0) & can_emit & idle;
  wire in_full = in_total >= FLIT_SLOTS;
  wire fill_full = fill_q >= FLIT_SLOTS;
  wire emit_full = can_emit & (pack_take ? in_full : fill_full);
  wire emit = emit_full | close_go;

  // Place row A at the fill point and rows B and C right after it. Their
  // offsets are registered, so the shifts start from flops.
  reg [5:0] off_b_q, off_c_q;
  wire [5:0] off_b = off_b_q;
  wire [5:0] off_c = off_c_q;
  wire [NC*SW-1:0] place_a = {{(NC - 8) * SW{1'b0}}, fa_row} << (SW * fill_q);
  wire [NC*SW-1:0] place_b = {{(NC - 8) * SW{1'b0}}, fb_row} << (SW * off_b);
  wire [NC*SW-1:0] place_c = {{(NC - 8) * SW{1'b0}}, fc_row} << (SW * off_c);
  wire [2*NC-1:0] place_ka = {{2 * (NC - 8) {1'b0}}, fa_kinds_q} << (2 * fill_q);
  wire [2*NC-1:0] place_kb = {{2 * (NC - 8) {1'b0}}, fb_kinds_q} << (2 * off_b);
  wire [2*NC-1:0] place_kc = {{2 * (NC - 8) {1'b0}}, fc_kinds_q} << (2 * off_c);

  reg [NC*SW-1:0] comb_data;
  reg [2*NC-1:0] comb_kinds;
  integer cs;
  always @(*) begin
    for (cs = 0; cs < NC; cs = cs + 1) begin
      if (cs < fill_q) begin
        comb_data[SW*cs+:SW] = (cs < ACC) ? acc_q[SW*(cs%ACC)+:SW] : {SW{1'b0}};
        comb_kinds[2*cs+:2]  = (cs < ACC) ? acc_kinds_q[2*(cs%ACC)+:2] : TBL_SK_EMPTY;
      end else if (cs < off_b) begin
        comb_data[SW*cs+:SW] = place_a[SW*cs+:SW];
        comb_kinds[2*cs+:2]  = pack_take ? place_ka[2*cs+:2] : TBL_SK_EMPTY;
      end else if (cs < off_c) begin
        comb_data[SW*cs+:SW] = place_b[SW*cs+:SW];
        comb_kinds[2*cs+:2]  = pack_take ? place_kb[2*cs+:2] : TBL_SK_EMPTY;
      end else begin
        comb_data[SW*cs+:SW] = place_c[SW*cs+:SW];
        comb_kinds[2*cs+:2]  = pack_take ? place_kc[2*cs+:2] : TBL_SK_EMPTY;
      end
    end
  end

  // Zero the empty slots of a flit
  reg [NP*SW-1:0] flit_data;
  integer zs;
  always @(*) begin
    for (zs = 0; zs < NP; zs = zs + 1)
    flit_data[SW*zs+:SW] = (comb_kinds[2*zs+:2] == TBL_SK_EMPTY) ? {SW{1'b0}} : comb_data[SW*zs+:SW];
  end

  wire [5:0] in_left = in_total - FLIT_SLOTS;
  wire [5:0] fill_left = fill_q - FLIT_SLOTS;
  reg  [5:0] fill_after;
  always @(*) begin
    if (pack_take) fill_after = emit_full ? in_left : in_total;
    else if (emit_full) fill_after = fill_left;
    else if (close_go) fill_after = 6'd0;
    else fill_after = fill_q;
  end

  // Form the next offsets of rows B and C for every outcome of the take and the
  // emit, and choose among them by those late decisions. A take loads the next
  // fetch, and without one the fetch stage keeps its rows or loads when empty.
  wire [5:0] a_new = have0 ? {2'b00, a_n} : 6'd0;
  wire [5:0] ab_new = a_new + ((have0 && b_valid) ? {2'b00, b_n} : 6'd0);
  wire [5:0] a_hold = fetch_valid_q ? {2'b00, fa_n_q} : a_new;
  wire [5:0] ab_hold = fetch_valid_q ? {2'b00, fa_n_q} + {2'b00, fb_n_q} : ab_new;
  wire [5:0] b_take_emit = in_left + a_new;
  wire [5:0] c_take_emit = in_left + ab_new;
  wire [5:0] b_take = in_total + a_new;
  wire [5:0] c_take = in_total + ab_new;
  wire [5:0] b_keep_emit = fill_left + a_hold;
  wire [5:0] c_keep_emit = fill_left + ab_hold;
  wire [5:0] b_keep = fill_q + a_hold;
  wire [5:0] c_keep = fill_q + ab_hold;
  reg [5:0] off_b_d, off_c_d;
  always @(*) begin
    if (pack_take) begin
      off_b_d = emit_full ? b_take_emit : b_take;
      off_c_d = emit_full ? c_take_emit : c_take;
    end else if (emit_full) begin
      off_b_d = b_keep_emit;
      off_c_d = c_keep_emit;
    end else if (close_go) begin
      off_b_d = a_hold;
      off_c_d = ab_hold;
    end else begin
      off_b_d = b_keep;
      off_c_d = c_keep;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 6'd0;
      off_b_q <= 6'd0;
      off_c_q <= 6'd0;
      room_q <= ACC_SLOTS;
      room_emit_q <= TAKE_MAX;
      acc_kinds_q <= {2 * ACC{1'b0}};
      out_valid_q <= 1'b0;
      out_kinds_q <= {2 * NP{1'b0}};
      idle_cnt_q <= {WAIT_W{1'b0}};
    end else if (flush) begin
      fill_q <= 6'd0;
      off_b_q <= 6'd0;
      off_c_q <= 6'd0;
      room_q <= ACC_SLOTS;
      room_emit_q <= TAKE_MAX;
      acc_kinds_q <= {2 * ACC{1'b0}};
      out_valid_q <= 1'b0;
      out_kinds_q <= {2 * NP{1'b0}};
      idle_cnt_q <= {WAIT_W{1'b0}};
    end else begin
      fill_q <= fill_after;
      off_b_q <= off_b_d;
      off_c_q <= off_c_d;
      room_q <= ACC_SLOTS - fill_after;
      room_emit_q <= TAKE_MAX - fill_after;
      acc_kinds_q <= emit_full ? comb_kinds[2*NP+:2*ACC] :
          (close_go ? {2 * ACC{1'b0}} : comb_kinds[0+:2*ACC]);
      if (emit) begin
        out_valid_q <= 1'b1;
        out_kinds_q <= comb_kinds[0+:2*NP];
      end else if (pk_flit_ready) begin
        out_valid_q <= 1'b0;
      end
      if (!idle || emit) idle_cnt_q <= {WAIT_W{1'b0}};
      else if (idle_cnt_q != WAIT_DONE) idle_cnt_q <= idle_cnt_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    acc_q <= emit_full ? comb_data[SW*NP+:SW*ACC] : comb_data[0+:SW*ACC];
    if (emit) out_data_q <= flit_data;
  end

  assign pk_flit_valid = out_valid_q;
  assign pk_flit_data  = {out_data_q, {SW{1'b0}}};
  assign pk_flit_kinds = out_kinds_q;

endmodule
