// Transmit credit check and arbiter

module tbl_tx_arb #(
    parameter integer NSRC = 20,
    parameter [NSRC*3-1:0] SRC_VC = {NSRC{3'd0}},
    parameter [NSRC*2-1:0] SRC_PORT = {NSRC{2'd0}},
    parameter integer SRC_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire grant_room,
    input wire lead_short,

    // Oldest two messages of each source
    input  wire [  NSRC-1:0] desc_head_valid,
    input  wire [NSRC*5-1:0] desc_head_slots,
    input  wire [NSRC*5-1:0] desc_head_charge,
    input  wire [NSRC*2-1:0] desc_head_rows,
    input  wire [NSRC*4-1:0] desc_head_last,
    input  wire [  NSRC-1:0] desc_next_valid,
    input  wire [NSRC*5-1:0] desc_next_slots,
    input  wire [NSRC*5-1:0] desc_next_charge,
    input  wire [NSRC*2-1:0] desc_next_rows,
    input  wire [NSRC*4-1:0] desc_next_last,
    input  wire [  NSRC-1:0] desc_next2_valid,
    input  wire [NSRC*5-1:0] desc_next2_slots,
    input  wire [  NSRC-1:0] desc_open,
    output wire [  NSRC-1:0] desc_pop,

    // Weights, caps and the tracker view
    input wire [ 63:0] cfg_vc_weight,
    input wire [ 31:0] cfg_port_weight,
    input wire [103:0] cfg_vc_cap,
    input wire [103:0] trk_res_avail,
    input wire [103:0] trk_sh_used,
    input wire [ 12:0] trk_sh_avail,

    // Grants, registered
    output reg [1:0] gnt_valid_q,
    output reg [2*SRC_W-1:0] gnt_src_q,
    output reg [5:0] gnt_vc_q,
    output reg [1:0] gnt_pool_q,
    output reg [9:0] gnt_slots_q,
    output reg [3:0] gnt_rows_q,
    output reg [7:0] gnt_last_q
);

  // The shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NVC = TBL_NUM_VC;
  localparam integer AV_W = 15;
  localparam signed [AV_W-1:0] LEVEL_STEP = TBL_MSG_MAX_SLOTS[AV_W-1:0];
  localparam signed [AV_W-1:0] LEVEL_STEP2 = 2 * LEVEL_STEP;
  localparam signed [AV_W-1:0] LEVEL_STEP3 = 3 * LEVEL_STEP;

  // Bit k of the coverage levels is set when the pool still covers the message
  // after k more grants of the largest size. The margins (credit less k such grants) are
  // formed per pool ahead of the message size, which then only meets a compare.
  function automatic [3:0] cover_levels;
    input [4*AV_W-1:0] margins;
    input [4:0] slots;
    input valid;
    integer lvl;
    reg [AV_W-1:0] margin;
    begin
      for (lvl = 0; lvl < 4; lvl = lvl + 1) begin
        margin = margins[AV_W*lvl+:AV_W];
        cover_levels[lvl] = valid & ~margin[AV_W-1] &
            ((|margin[AV_W-2:5]) | (margin[4:0] >= slots));
      end
    end
  endfunction

  // Add the grants in flight to each level's step first, so that every margin
  // takes one subtraction from the credit
  function automatic [4*AV_W-1:0] margins_of;
    input signed [AV_W-1:0] credit;
    input [5:0] flight;
    reg signed [AV_W-1:0] take0, take1, take2, take3;
    begin
      take0 = $signed({{(AV_W - 6) {1'b0}}, flight});
      take1 = take0 + LEVEL_STEP;
      take2 = take0 + LEVEL_STEP2;
      take3 = take0 + LEVEL_STEP3;
      margins_of = {credit - take3, credit - take2, credit - take1, credit - take0};
    end
  endfunction

  // Level at the count of grants in flight, from its thermometer bits
  function automatic level_at;
    input [2:0] levels;
    input ge1;
    input ge2;
    begin
      level_at = levels[0] & (~ge1 | levels[1]) & (~ge2 | levels[2]);
    end
  endfunction

  // Sources of each VC, and those alone on their VC
  function automatic [NSRC-1:0] vc_members;
    input [2:0] vc;
    integer i;
    begin
      for (i = 0; i < NSRC; i = i + 1) vc_members[i] = SRC_VC[3*i+:3] == vc;
    end
  endfunction

  function automatic [NSRC-1:0] lone_sources;
    input [NSRC*3-1:0] map;
    integer i, j, n;
    begin
      for (i = 0; i < NSRC; i = i + 1) begin
        n = 0;
        for (j = 0; j < NSRC; j = j + 1) if (map[3*j+:3] == map[3*i+:3]) n = n + 1;
        lone_sources[i] = n == 1;
      end
    end
  endfunction

  localparam [NSRC-1:0] LONE = lone_sources(SRC_VC);

  reg [9:0] gnt_charge_q;

  // Sources granted in the last cycle, whose queues pop in this one
  reg [NSRC-1:0] pick1_q, pick2_q;
  wire [NSRC-1:0] popped_q = pick1_q | pick2_q;

  // Credits in flight per pool and cap, from each grant's registered pool flags
  // so that no VC decode sits in front of the sums
  reg [NVC-1:0] fl_res1_q, fl_res2_q, fl_cap1_q, fl_cap2_q;
  reg fl_sh1_q, fl_sh2_q;
  wire [5:0] slots1_q = {1'b0, gnt_slots_q[4:0]};
  wire [5:0] slots2_q = {1'b0, gnt_slots_q[9:5]};
  reg [5:0] flight_res[0:NVC-1];
  reg [5:0] flight_cap[0:NVC-1];
  reg [5:0] flight_sh;
  integer av;
  always @(*) begin
    flight_sh = (fl_sh1_q ? slots1_q : 6'd0) + (fl_sh2_q ? slots2_q : 6'd0);
    for (av = 0; av < NVC; av = av + 1) begin
      flight_res[av] = (fl_res1_q[av] ? slots1_q : 6'd0) + (fl_res2_q[av] ? slots2_q : 6'd0);
      flight_cap[av] = (fl_cap1_q[av] ? slots1_q : 6'd0) + (fl_cap2_q[av] ? slots2_q : 6'd0);
    end
  end

  // Margins per pool and cap
  reg [4*AV_W-1:0] margin_res[0:NVC-1];
  reg [4*AV_W-1:0] margin_cap[0:NVC-1];
  reg [4*AV_W-1:0] margin_sh;
  integer mg;
  always @(*) begin
    margin_sh = margins_of($signed({2'b00, trk_sh_avail}), flight_sh);
    for (mg = 0; mg < NVC; mg = mg + 1) begin
      margin_res[mg] = margins_of($signed({2'b00, trk_res_avail[13*mg+:13]}), flight_res[mg]);
      margin_cap[mg] = margins_of(
        $signed(
            {2'b00, cfg_vc_cap[13*mg+:13]}
        ) - $signed(
            {2'b00, trk_sh_used[13*mg+:13]}
        ),
        flight_cap[mg]
      );
    end
  end

  // Offer of each source in the next cycle, formed for both outcomes of the
  // pick now. The queues pop one cycle after the grant, so the grants of this
  // cycle and the last are not yet seen in the descriptors.
  reg [5*NSRC-1:0] stay_slots, move_slots;
  reg [NSRC-1:0] stay_valid, move_valid;
  integer ns;
  always @(*) begin
    for (ns = 0; ns < NSRC; ns = ns + 1) begin
      if (popped_q[ns]) begin
        stay_slots[5*ns+:5] = desc_next_slots[5*ns+:5];
        stay_valid[ns]      = desc_next_valid[ns];
        move_slots[5*ns+:5] = desc_next2_slots[5*ns+:5];
        move_valid[ns]      = desc_next2_valid[ns];
      end else begin
        stay_slots[5*ns+:5] = desc_head_slots[5*ns+:5];
        stay_valid[ns]      = desc_head_valid[ns];
        move_slots[5*ns+:5] = desc_next_slots[5*ns+:5];
        move_valid[ns]      = desc_next_valid[ns];
      end
    end
  end

  // Register the coverage levels of both offers, so the pick only selects
  // between them by its own last grant
  reg [4*NSRC-1:0] stay_res_q, stay_sh_q, stay_cap_q;
  reg [4*NSRC-1:0] move_res_q, move_sh_q, move_cap_q;
  integer es;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stay_res_q <= {4 * NSRC{1'b0}};
      stay_sh_q  <= {4 * NSRC{1'b0}};
      stay_cap_q <= {4 * NSRC{1'b0}};
      move_res_q <= {4 * NSRC{1'b0}};
      move_sh_q  <= {4 * NSRC{1'b0}};
      move_cap_q <= {4 * NSRC{1'b0}};
    end else if (lc_flush) begin
      stay_res_q <= {4 * NSRC{1'b0}};
      stay_sh_q  <= {4 * NSRC{1'b0}};
      stay_cap_q <= {4 * NSRC{1'b0}};
      move_res_q <= {4 * NSRC{1'b0}};
      move_sh_q  <= {4 * NSRC{1'b0}};
      move_cap_q <= {4 * NSRC{1'b0}};
    end else begin
      for (es = 0; es < NSRC; es = es + 1) begin
        stay_res_q[4*es+:4] <= cover_levels(
            margin_res[SRC_VC[3*es+:3]], stay_slots[5*es+:5], stay_valid[es]
        );
        stay_sh_q[4*es+:4] <= cover_levels(margin_sh, stay_slots[5*es+:5], stay_valid[es]);
        stay_cap_q[4*es+:4] <= cover_levels(
            margin_cap[SRC_VC[3*es+:3]], stay_slots[5*es+:5], stay_valid[es]
        );
        move_res_q[4*es+:4] <= cover_levels(
            margin_res[SRC_VC[3*es+:3]], move_slots[5*es+:5], move_valid[es]
        );
        move_sh_q[4*es+:4] <= cover_levels(margin_sh, move_slots[5*es+:5], move_valid[es]);
        move_cap_q[4*es+:4] <= cover_levels(
            margin_cap[SRC_VC[3*es+:3]], move_slots[5*es+:5], move_valid[es]
        );
      end
    end
  end

  // Grants in flight per pool and cap, kept as thermometer bits (one or more,
  // two) so that the level select needs no decode
  reg [NVC-1:0] res_ge1_q, res_ge2_q, cap_ge1_q, cap_ge2_q;
  reg sh_ge1_q, sh_ge2_q;

  // Credit for the first pick, and for a second pick that must leave room for
  // the first at its largest size on every pool and cap, so the two picks are
  // made side by side rather than one after the other. The levels are monotone,
  // so the one at the count of grants in flight is an AND-OR of the thermometer.
  reg [NSRC-1:0] ok1, res1, cap1, ok2, res2;
  reg [3:0] lvl_res, lvl_sh, lvl_cap;
  reg r_ge1, r_ge2, c_ge1, c_ge2;
  integer o1;
  always @(*) begin
    for (o1 = 0; o1 < NSRC; o1 = o1 + 1) begin
      lvl_res = popped_q[o1] ? move_res_q[4*o1+:4] : stay_res_q[4*o1+:4];
      lvl_sh = popped_q[o1] ? move_sh_q[4*o1+:4] : stay_sh_q[4*o1+:4];
      lvl_cap = popped_q[o1] ? move_cap_q[4*o1+:4] : stay_cap_q[4*o1+:4];
      r_ge1 = res_ge1_q[SRC_VC[3*o1+:3]];
      r_ge2 = res_ge2_q[SRC_VC[3*o1+:3]];
      c_ge1 = cap_ge1_q[SRC_VC[3*o1+:3]];
      c_ge2 = cap_ge2_q[SRC_VC[3*o1+:3]];
      res1[o1] = level_at(lvl_res[2:0], r_ge1, r_ge2);
      cap1[o1] = level_at(lvl_cap[2:0], c_ge1, c_ge2);
      ok1[o1] = res1[o1] | (level_at(lvl_sh[2:0], sh_ge1_q, sh_ge2_q) & cap1[o1]);
      res2[o1] = level_at(lvl_res[3:1], r_ge1, r_ge2);
      ok2[o1] = res2[o1] |
          (level_at(lvl_sh[3:1], sh_ge1_q, sh_ge2_q) & level_at(lvl_cap[3:1], c_ge1, c_ge2));
    end
  end

  // Offered message of each source, past the one that pops this cycle
  localparam integer MSG_W = SRC_W + 16;
  reg [MSG_W*NSRC-1:0] offer_msg;
  integer os;
  always @(*) begin
    for (os = 0; os < NSRC; os = os + 1) begin
      if (popped_q[os]) begin
        offer_msg[MSG_W*os+:MSG_W] = {
          os[SRC_W-1:0],
          desc_next_last[4*os+:4],
          desc_next_rows[2*os+:2],
          desc_next_charge[5*os+:5],
          desc_next_slots[5*os+:5]
        };
      end else begin
        offer_msg[MSG_W*os+:MSG_W] = {
          os[SRC_W-1:0],
          desc_head_last[4*os+:4],
          desc_head_rows[2*os+:2],
          desc_head_charge[5*os+:5],
          desc_head_slots[5*os+:5]
        };
      end
    end
  end

  // A source ahead holds a second grant back from the sources behind it while
  // another whole message waits behind its offer or its offer takes more than
  // one row
  reg [NSRC-1:0] hold2;
  integer hs;
  always @(*) begin
    for (hs = 0; hs < NSRC; hs = hs + 1)
    hold2[hs] = move_valid[hs] | (offer_msg[MSG_W*hs+10+:2] != 2'd1);
  end

  // Inverse weights round(32768 / w), a weight of 0 taken as 1. The quotient
  // never exceeds 32768, so its upper bits are dropped.
  localparam integer INV_W = 16;
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [256*INV_W-1:0] inverse_table;
    input integer unused;
    integer w, weight, quotient;
    begin
      inverse_table = {256 * INV_W{1'b0}};
      for (w = 0; w < 256; w = w + 1) begin
        weight = (w == 0) ? 1 : w;
        quotient = (65536 + weight) / (2 * weight);
        inverse_table[INV_W*w+:INV_W] = quotient[INV_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [256*INV_W-1:0] INVERSE = inverse_table(0);
  localparam [INV_W-1:0] INVERSE_ONE = 16'd32768;

  // Service counters. Every counter is held within 2^SPAN_BIT of the service
  // level, so counters differ by far less than the half range of the modular
  // compares. The bound is 64 slots of service at weight 1, over three of the
  // largest charges, so sources that take turns stay clear of it.
  localparam integer TAG_W = 26;
  localparam integer SPAN_BIT = 21;
  localparam integer SPAN_SHIFT = 5;

  // Thirty-two slots of service at a weight
  function automatic [TAG_W-1:0] span_of;
    input [INV_W-1:0] inverse;
    begin
      span_of = {{(TAG_W - INV_W - SPAN_SHIFT) {1'b0}}, inverse, {SPAN_SHIFT{1'b0}}};
    end
  endfunction

  // Modular order of two counters
  function automatic tag_le;
    input [TAG_W-1:0] a;
    input [TAG_W-1:0] b;
    reg [TAG_W-1:0] diff;
    begin
      diff   = b - a;
      tag_le = ~diff[TAG_W-1];
    end
  endfunction

  // Service level after up to two grants, the larger of the level and the
  // granted counters. The three compares are made side by side.
  function automatic [TAG_W-1:0] level_next_of;
    input [TAG_W-1:0] level;
    input [TAG_W-1:0] tag1;
    input valid1;
    input [TAG_W-1:0] tag2;
    input valid2;
    reg above1, above2, over1;
    begin
      above1 = valid1 & ~tag_le(tag1, level);
      above2 = valid2 & ~tag_le(tag2, level);
      over1  = valid2 & ~tag_le(tag2, tag1);
      if (above1 ? over1 : above2) level_next_of = tag2;
      else if (above1) level_next_of = tag1;
      else level_next_of = level;
    end
  endfunction

  // Counter of the next cycle: lift a counter below the service level to the
  // level while its source is idle or its weight has just changed, hold it
  // within 2^SPAN_BIT of the level otherwise, then add the grants. The grants
  // are added to the counter and to the level side by side with the level
  // compare, and a bound differs from the level only above SPAN_BIT.
  function automatic [TAG_W-1:0] tag_next_of;
    input [TAG_W-1:0] tag;
    input [TAG_W-1:0] level;
    input lift;
    input [2*TAG_W-1:0] add;
    reg [TAG_W-1:0] rel, tag_sum, level_sum;
    reg [2*TAG_W-1:0] tag_add, level_add;
    reg [TAG_W-SPAN_BIT-1:0] top;
    begin
      rel = tag - level;
      tag_add = csa_of(tag, add[0+:TAG_W], add[TAG_W+:TAG_W]);
      level_add = csa_of(level, add[0+:TAG_W], add[TAG_W+:TAG_W]);
      tag_sum = sum_of(tag_add[0+:TAG_W], tag_add[TAG_W+:TAG_W]);
      level_sum = sum_of(level_add[0+:TAG_W], level_add[TAG_W+:TAG_W]);
      top = level_sum[TAG_W-1:SPAN_BIT];
      if (lift && rel[TAG_W-1]) tag_next_of = level_sum;
      else if (rel[TAG_W-1] && !(&rel[TAG_W-2:SPAN_BIT]))
        tag_next_of = {top - 1'b1, level_sum[SPAN_BIT-1:0]};
      else if (!rel[TAG_W-1] && |rel[TAG_W-2:SPAN_BIT])
        tag_next_of = {top + 1'b1, level_sum[SPAN_BIT-1:0]};
      else tag_next_of = tag_sum;
    end
  endfunction

  // Reduce three operands to a sum and a carry word. The carry word's bit 0 is
  // always clear, which lets a caller inject a one there for a subtraction.
  function automatic [2*TAG_W-1:0] csa_of;
    input [TAG_W-1:0] a;
    input [TAG_W-1:0] b;
    input [TAG_W-1:0] c;
    reg [TAG_W-2:0] carry;
    begin
      carry  = (a[TAG_W-2:0] & b[TAG_W-2:0]) | (a[TAG_W-2:0] & c[TAG_W-2:0]) |
          (b[TAG_W-2:0] & c[TAG_W-2:0]);
      csa_of = {carry, 1'b0, a ^ b ^ c};
    end
  endfunction

  // Odd multiples 3, 5 and 7 of an inverse weight
  localparam integer ODD_W = 18;

  function automatic [3*ODD_W-1:0] odd_of;
    input [INV_W-1:0] inverse;
    reg [ODD_W-1:0] base;
    begin
      base   = {{(ODD_W - INV_W) {1'b0}}, inverse};
      odd_of = {base * 3'd7, base * 3'd5, base * 3'd3};
    end
  endfunction

  // Multiple 0 to 7 of an inverse weight, from the registered odd multiples
  function automatic [TAG_W-1:0] multiple_of;
    input [2:0] digit;
    input [INV_W-1:0] inverse;
    input [3*ODD_W-1:0] odd;
    reg [TAG_W-1:0] one, three, five, seven;
    begin
      one   = {{(TAG_W - INV_W) {1'b0}}, inverse};
      three = {{(TAG_W - ODD_W) {1'b0}}, odd[0+:ODD_W]};
      five  = {{(TAG_W - ODD_W) {1'b0}}, odd[ODD_W+:ODD_W]};
      seven = {{(TAG_W - ODD_W) {1'b0}}, odd[2*ODD_W+:ODD_W]};
      case (digit)
        3'd0: multiple_of = {TAG_W{1'b0}};
        3'd1: multiple_of = one;
        3'd2: multiple_of = one << 1;
        3'd3: multiple_of = three;
        3'd4: multiple_of = one << 2;
        3'd5: multiple_of = five;
        3'd6: multiple_of = three << 1;
        default: multiple_of = seven;
      endcase
    end
  endfunction

  // Product of a charge and an inverse weight as two words, one multiple per
  // octal digit of the charge, so that no adder sits in front of the compares
  function automatic [2*TAG_W-1:0] product_of;
    input [5:0] charge;
    input [INV_W-1:0] inverse;
    input [3*ODD_W-1:0] odd;
    begin
      product_of = {
        multiple_of(charge[5:3], inverse, odd) << 3, multiple_of(charge[2:0], inverse, odd)
      };
    end
  endfunction

  // Sum of two words with its carries from a parallel prefix, since a ripple
  // carry over the whole width does not fit the cycle behind the product words
  function automatic [TAG_W-1:0] sum_of;
    input [TAG_W-1:0] a;
    input [TAG_W-1:0] b;
    reg [TAG_W-1:0] generate_bits, propagate_bits, half;
    integer d, k;
    begin
      half = a ^ b;
      generate_bits = a & b;
      propagate_bits = half;
      for (d = 1; d < TAG_W; d = d * 2) begin
        for (k = TAG_W - 1; k >= d; k = k - 1) begin
          generate_bits[k]  = generate_bits[k] | (propagate_bits[k] & generate_bits[k-d]);
          propagate_bits[k] = propagate_bits[k] & propagate_bits[k-d];
        end
      end
      sum_of = half ^ {generate_bits[TAG_W-2:0], 1'b0};
    end
  endfunction

  // Sign of (a + b) - (c + d), the pairs in carry-save form, so that a compare
  // of two charged counters takes a single carry chain
  function automatic below_of;
    input [2*TAG_W-1:0] ab;
    input [2*TAG_W-1:0] cd;
    reg [2*TAG_W-1:0] row0, row1;
    reg [TAG_W-1:0] diff;
    begin
      row0 = csa_of(ab[0+:TAG_W], ab[TAG_W+:TAG_W], ~cd[0+:TAG_W]);
      row0[TAG_W] = 1'b1;
      row1 = csa_of(row0[0+:TAG_W], row0[TAG_W+:TAG_W], ~cd[TAG_W+:TAG_W]);
      row1[TAG_W] = 1'b1;
      diff = sum_of(row1[0+:TAG_W], row1[TAG_W+:TAG_W]);
      below_of = diff[TAG_W-1];
    end
  endfunction

  // Order of two charged counters in carry-save form, ties to a
  function automatic order_le;
    input [2*TAG_W-1:0] a;
    input [2*TAG_W-1:0] b;
    begin
      order_le = ~below_of(b, a);
    end
  endfunction

  // A counter within 32 slots of service of the lowest counter that could take
  // a first grant, at that one's weight, may take a second grant in a cycle.
  // The charged counter comes in carry-save form and both differences are
  // formed side by side.
  function automatic near_of;
    input [2*TAG_W-1:0] charged;
    input [TAG_W-1:0] lowest;
    input [INV_W-1:0] lowest_inverse;
    reg [2*TAG_W-1:0] rel;
    reg [  TAG_W-1:0] diff;
    begin
      rel = csa_of(charged[0+:TAG_W], charged[TAG_W+:TAG_W], ~lowest);
      rel[TAG_W] = 1'b1;
      diff = sum_of(rel[0+:TAG_W], rel[TAG_W+:TAG_W]);
      near_of = diff[TAG_W-1] | below_of(rel, {{TAG_W{1'b0}}, span_of(lowest_inverse)});
    end
  endfunction

  // Register the weights, then their inverses
  reg [63:0] vc_weight_q;
  reg [31:0] port_weight_q;
  reg [INV_W-1:0] vc_inv_q[0:NVC-1];
  reg [INV_W-1:0] port_inv_q[0:3];
  reg [INV_W-1:0] vc_inv_d[0:NVC-1];
  reg [INV_W-1:0] port_inv_d[0:3];
  reg [3*ODD_W-1:0] vc_odd_q[0:NVC-1];
  reg [3*ODD_W-1:0] port_odd_q[0:3];
  integer iw;
  always @(*) begin
    for (iw = 0; iw < NVC; iw = iw + 1) vc_inv_d[iw] = INVERSE[INV_W*vc_weight_q[8*iw+:8]+:INV_W];
    for (iw = 0; iw < 4; iw = iw + 1) port_inv_d[iw] = INVERSE[INV_W*port_weight_q[8*iw+:8]+:INV_W];
  end

  // Mark a VC or port whose inverse weight changes, for one cycle
  reg [NVC-1:0] vc_renew_q;
  reg [3:0] port_renew_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_weight_q   <= {8{8'd1}};
      port_weight_q <= {4{8'd1}};
      for (iw = 0; iw < NVC; iw = iw + 1) vc_inv_q[iw] <= INVERSE_ONE;
      for (iw = 0; iw < 4; iw = iw + 1) port_inv_q[iw] <= INVERSE_ONE;
      for (iw = 0; iw < NVC; iw = iw + 1) vc_odd_q[iw] <= odd_of(INVERSE_ONE);
      for (iw = 0; iw < 4; iw = iw + 1) port_odd_q[iw] <= odd_of(INVERSE_ONE);
      vc_renew_q   <= {NVC{1'b0}};
      port_renew_q <= 4'd0;
    end else begin
      vc_weight_q   <= cfg_vc_weight;
      port_weight_q <= cfg_port_weight;
      for (iw = 0; iw < NVC; iw = iw + 1) begin
        vc_inv_q[iw]   <= vc_inv_d[iw];
        vc_odd_q[iw]   <= odd_of(vc_inv_d[iw]);
        vc_renew_q[iw] <= vc_inv_d[iw] != vc_inv_q[iw];
      end
      for (iw = 0; iw < 4; iw = iw + 1) begin
        port_inv_q[iw]   <= port_inv_d[iw];
        port_odd_q[iw]   <= odd_of(port_inv_d[iw]);
        port_renew_q[iw] <= port_inv_d[iw] != port_inv_q[iw];
      end
    end
  end

  // Backlogged sources. A source is backlogged while it offers a whole message
  // or is writing one, so a source that cannot carry its share keeps its low
  // counter between messages. At the VC level a whole message that its credit
  // has not covered since the last cycle does not count, so a VC stalled by its
  // consumer is lifted with the idle ones. One that its own cap still covers
  // counts, so a VC that waits only for the shared pool keeps its place.
  reg [NSRC-1:0] offer_seen_q;
  wire [NSRC-1:0] port_backlog = stay_valid | desc_open;
  wire [NSRC-1:0] vc_backlog = ok1 | cap1 | (stay_valid & ~offer_seen_q) | desc_open;
  reg [NVC-1:0] vc_backlog_d;
  integer bv;
  always @(*) begin
    for (bv = 0; bv < NVC; bv = bv + 1) vc_backlog_d[bv] = |(vc_backlog & vc_members(bv[2:0]));
  end

  // Sources that could take a first grant, the reference of the near bits. A
  // source that only writes its next message keeps its low counter, and no
  // other source would be near it, so it is left out.
  reg [NVC-1:0] vc_ready_d;
  integer rd;
  always @(*) begin
    for (rd = 0; rd < NVC; rd = rd + 1) vc_ready_d[rd] = |(ok1 & vc_members(rd[2:0]));
  end

  reg [ NVC-1:0] vc_backlog_q;
  reg [NSRC-1:0] port_backlog_q;
  reg [ NVC-1:0] vc_ready_q;
  reg [NSRC-1:0] port_ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_seen_q   <= {NSRC{1'b0}};
      vc_backlog_q   <= {NVC{1'b0}};
      port_backlog_q <= {NSRC{1'b0}};
      vc_ready_q     <= {NVC{1'b0}};
      port_ready_q   <= {NSRC{1'b0}};
    end else if (lc_flush) begin
      offer_seen_q   <= {NSRC{1'b0}};
      vc_backlog_q   <= {NVC{1'b0}};
      port_backlog_q <= {NSRC{1'b0}};
      vc_ready_q     <= {NVC{1'b0}};
      port_ready_q   <= {NSRC{1'b0}};
    end else begin
      offer_seen_q   <= stay_valid;
      vc_backlog_q   <= vc_backlog_d;
      port_backlog_q <= port_backlog;
      vc_ready_q     <= vc_ready_d;
      port_ready_q   <= ok1;
    end
  end

  // Order of the sources from registered bits. Row s of ahead holds the sources
  // that come before source s: a lower VC counter, or on one VC a lower port
  // counter, with ties to the lower index.
  reg [NVC*NVC-1:0] vc_before_q;
  reg [NSRC*NSRC-1:0] port_before_q;
  reg [NVC-1:0] vc_near_q;
  reg [NSRC-1:0] port_near_q;
  reg [NSRC*NSRC-1:0] ahead;
  reg [NSRC-1:0] turn2;
  integer sa, sb;
  always @(*) begin
    for (sa = 0; sa < NSRC; sa = sa + 1) begin
      turn2[sa] = vc_near_q[SRC_VC[3*sa+:3]] & (LONE[sa] | port_near_q[sa]);
      for (sb = 0; sb < NSRC; sb = sb + 1) begin
        if (sa == sb) ahead[NSRC*sa+sb] = 1'b0;
        else if (SRC_VC[3*sa+:3] != SRC_VC[3*sb+:3])
          ahead[NSRC*sa+sb] = vc_before_q[{SRC_VC[3*sb+:3], SRC_VC[3*sa+:3]}];
        else ahead[NSRC*sa+sb] = port_before_q[NSRC*sb+sa];
      end
    end
  end

  // Find the picks
  wire [NSRC-1:0] pick1, pick2;
  wire [NVC-1:0] f_vc1, f_vc2, s_res1, s_res2, s_cap1, s_cap2;
  wire s_sh1, s_sh2, s_any2;
  wire [MSG_W-1:0] msg1, msg2;

  tbl_tx_arb_pick #(
      .NSRC  (NSRC),
      .SRC_VC(SRC_VC),
      .NVC   (NVC),
      .MSG_W (MSG_W)
  ) u_pick (
      .ok1       (ok1),
      .res1      (res1),
      .ok2       (ok2),
      .res2      (res2),
      .turn2     (turn2),
      .hold2     (hold2),
      .lead_short(lead_short),
      .ahead     (ahead),
      .offer_msg (offer_msg),
      .pick1     (pick1),
      .pick2     (pick2),
      .f_vc1     (f_vc1),
      .f_vc2     (f_vc2),
      .s_res1    (s_res1),
      .s_res2    (s_res2),
      .s_cap1    (s_cap1),
      .s_cap2    (s_cap2),
      .s_sh1     (s_sh1),
      .s_sh2     (s_sh2),
      .s_any2    (s_any2),
      .msg1      (msg1),
      .msg2      (msg2)
  );

  // Grant only while the link is up and the aligner has room. The first pick
  // takes any candidate, so a first grant is made whenever any source can.
  wire enable = lc_up & grant_room & ~lc_flush;
  wire grant1 = enable & |ok1;
  wire grant2 = enable & s_any2;

  // Pop the queues from the registered grants
  assign desc_pop = popped_q;

  // Draw a grant on the shared pool when its reserved pool does not cover it
  wire pool1 = s_sh1;
  wire pool2 = s_sh2;

  wire [SRC_W-1:0] src1 = msg1[16+:SRC_W];
  wire [SRC_W-1:0] src2 = msg2[16+:SRC_W];
  wire [3:0] last1 = msg1[12+:4];
  wire [3:0] last2 = msg2[12+:4];
  wire [1:0] rows1 = msg1[10+:2];
  wire [1:0] rows2 = msg2[10+:2];
  wire [4:0] charge1 = msg1[5+:5];
  wire [4:0] charge2 = msg2[5+:5];
  wire [4:0] slots1 = msg1[0+:5];
  wire [4:0] slots2 = msg2[0+:5];

  reg [2:0] vc1, vc2;
  integer ev;
  always @(*) begin
    vc1 = 3'd0;
    vc2 = 3'd0;
    for (ev = 0; ev < NVC; ev = ev + 1) begin
      if (f_vc1[ev]) vc1 = vc1 | ev[2:0];
      if (f_vc2[ev]) vc2 = vc2 | ev[2:0];
    end
  end

  // Register the charge of each grant on its VC's own bits, so the counters
  // need no VC decode
  reg [5*NVC-1:0] vc_charge1_q, vc_charge2_q;
  integer cv;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_charge1_q <= {5 * NVC{1'b0}};
      vc_charge2_q <= {5 * NVC{1'b0}};
    end else begin
      for (cv = 0; cv < NVC; cv = cv + 1) begin
        vc_charge1_q[5*cv+:5] <= (enable && f_vc1[cv]) ? charge1 : 5'd0;
        vc_charge2_q[5*cv+:5] <= (enable && f_vc2[cv]) ? charge2 : 5'd0;
      end
    end
  end

  // Register the grants
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_valid_q <= 2'b00;
      gnt_src_q <= {2 * SRC_W{1'b0}};
      gnt_vc_q <= 6'd0;
      gnt_pool_q <= 2'b00;
      gnt_slots_q <= 10'd0;
      gnt_charge_q <= 10'd0;
      gnt_rows_q <= 4'd0;
      gnt_last_q <= 8'd0;
      pick1_q <= {NSRC{1'b0}};
      pick2_q <= {NSRC{1'b0}};
      res_ge1_q <= {NVC{1'b0}};
      res_ge2_q <= {NVC{1'b0}};
      cap_ge1_q <= {NVC{1'b0}};
      cap_ge2_q <= {NVC{1'b0}};
      sh_ge1_q <= 1'b0;
      sh_ge2_q <= 1'b0;
      fl_res1_q <= {NVC{1'b0}};
      fl_res2_q <= {NVC{1'b0}};
      fl_cap1_q <= {NVC{1'b0}};
      fl_cap2_q <= {NVC{1'b0}};
      fl_sh1_q <= 1'b0;
      fl_sh2_q <= 1'b0;
    end else begin
      gnt_valid_q <= {grant2, grant1};
      gnt_src_q <= {src2, src1};
      gnt_vc_q <= {vc2, vc1};
      gnt_pool_q <= {pool2, pool1};
      gnt_slots_q <= {slots2, slots1};
      gnt_charge_q <= {charge2, charge1};
      gnt_rows_q <= {rows2, rows1};
      gnt_last_q <= {last2, last1};
      // A pick is empty when its grant is not made, so only the enable gates it
      pick1_q <= enable ? pick1 : {NSRC{1'b0}};
      pick2_q <= enable ? pick2 : {NSRC{1'b0}};
      res_ge1_q <= {NVC{enable}} & (s_res1 | s_res2);
      res_ge2_q <= {NVC{enable}} & s_res1 & s_res2;
      cap_ge1_q <= {NVC{enable}} & (s_cap1 | s_cap2);
      cap_ge2_q <= {NVC{enable}} & s_cap1 & s_cap2;
      sh_ge1_q <= enable & (s_sh1 | s_sh2);
      sh_ge2_q <= enable & s_sh1 & s_sh2;
      fl_res1_q <= {NVC{enable}} & s_res1;
      fl_res2_q <= {NVC{enable}} & s_res2;
      fl_cap1_q <= {NVC{enable}} & s_cap1;
      fl_cap2_q <= {NVC{enable}} & s_cap2;
      fl_sh1_q <= enable & s_sh1;
      fl_sh2_q <= enable & s_sh2;
    end
  end

  // Charge each grant its slots, or a read request its response size, times
  // the inverse weight of its VC and of its port. The products stay in
  // carry-save form up to the order compares.
  wire [2:0] gvc1 = gnt_vc_q[2:0];
  wire [2:0] gvc2 = gnt_vc_q[5:3];

  // Take each source's charge by its own port's inverse, to keep the port
  // decode off the counter path
  reg [5:0] port_charge[0:NSRC-1];
  integer gp;
  always @(*) begin
    for (gp = 0; gp < NSRC; gp = gp + 1)
    port_charge[gp] = {
      1'b0, pick1_q[gp] ? gnt_charge_q[4:0] : (pick2_q[gp] ? gnt_charge_q[9:5] : 5'd0)
    };
  end

  // VC counters and the service level, the largest counter granted. A VC that
  // runs ahead on second grants raises the level and so lifts the others with
  // it, which keeps their order rather than holding it at the upper bound.
  // The order and near bits are formed from the charged counter before it is
  // held or lifted, which keeps the level compare off their path. A grant then
  // shows in the order two cycles after it is made, and a hold or lift one
  // cycle later.
  reg [TAG_W-1:0] vc_tag_q[0:NVC-1];
  reg [TAG_W-1:0] vc_level_q;
  reg [TAG_W-1:0] vc_tag_d[0:NVC-1];
  reg [2*TAG_W-1:0] vc_charged[0:NVC-1];
  reg [2*TAG_W-1:0] vc_first, vc_second, vc_add;
  reg [TAG_W-1:0] vc_level_d;
  reg [  NVC-1:0] vc_lowest;
  reg [TAG_W-1:0] vc_low_tag;
  reg [INV_W-1:0] vc_low_inv;
  integer tv, tu;
  always @(*) begin
    vc_low_tag = {TAG_W{1'b0}};
    vc_low_inv = {INV_W{1'b0}};
    for (tv = 0; tv < NVC; tv = tv + 1) begin
      vc_lowest[tv] = vc_ready_q[tv];
      for (tu = 0; tu < NVC; tu = tu + 1)
      if (vc_ready_q[tu] && vc_before_q[NVC*tu+tv]) vc_lowest[tv] = 1'b0;
      if (vc_lowest[tv]) begin
        vc_low_tag = vc_low_tag | vc_tag_q[tv];
        vc_low_inv = vc_low_inv | vc_inv_q[tv];
      end
    end
    vc_level_d =
        level_next_of(vc_level_q, vc_tag_q[gvc1], gnt_valid_q[0], vc_tag_q[gvc2], gnt_valid_q[1]);
    for (tv = 0; tv < NVC; tv = tv + 1) begin
      vc_first = product_of({1'b0, vc_charge1_q[5*tv+:5]}, vc_inv_q[tv], vc_odd_q[tv]);
      vc_second = product_of({1'b0, vc_charge2_q[5*tv+:5]}, vc_inv_q[tv], vc_odd_q[tv]);
      vc_add = csa_of(vc_first[0+:TAG_W], vc_first[TAG_W+:TAG_W], vc_second[0+:TAG_W]);
      vc_add = csa_of(vc_add[0+:TAG_W], vc_add[TAG_W+:TAG_W], vc_second[TAG_W+:TAG_W]);
      vc_charged[tv] = csa_of(vc_tag_q[tv], vc_add[0+:TAG_W], vc_add[TAG_W+:TAG_W]);
      vc_tag_d[tv] =
          tag_next_of(vc_tag_q[tv], vc_level_q, ~vc_backlog_q[tv] | vc_renew_q[tv], vc_add);
    end
  end

  integer rv, ru;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rv = 0; rv < NVC; rv = rv + 1) vc_tag_q[rv] <= {TAG_W{1'b0}};
      vc_level_q <= {TAG_W{1'b0}};
      for (rv = 0; rv < NVC; rv = rv + 1)
      for (ru = 0; ru < NVC; ru = ru + 1) vc_before_q[NVC*rv+ru] <= rv < ru;
      vc_near_q <= {NVC{1'b1}};
    end else if (lc_flush) begin
      for (rv = 0; rv < NVC; rv = rv + 1) vc_tag_q[rv] <= {TAG_W{1'b0}};
      vc_level_q <= {TAG_W{1'b0}};
      for (rv = 0; rv < NVC; rv = rv + 1)
      for (ru = 0; ru < NVC; ru = ru + 1) vc_before_q[NVC*rv+ru] <= rv < ru;
      vc_near_q <= {NVC{1'b1}};
    end else begin
      for (rv = 0; rv < NVC; rv = rv + 1) vc_tag_q[rv] <= vc_tag_d[rv];
      vc_level_q <= vc_level_d;
      for (rv = 0; rv < NVC; rv = rv + 1) begin
        vc_near_q[rv] <= ~|vc_ready_q | near_of(vc_charged[rv], vc_low_tag, vc_low_inv);
        for (ru = 0; ru < NVC; ru = ru + 1) begin
          if (rv == ru) vc_before_q[NVC*rv+ru] <= 1'b0;
          else if (rv < ru) vc_before_q[NVC*rv+ru] <= order_le(vc_charged[rv], vc_charged[ru]);
          else vc_before_q[NVC*rv+ru] <= ~order_le(vc_charged[ru], vc_charged[rv]);
        end
      end
    end
  end

  // Port counters of the sources that share a VC, with a service level per VC
  reg [  TAG_W-1:0] port_tag_q  [0:NSRC-1];
  reg [  TAG_W-1:0] port_level_q[ 0:NVC-1];
  reg [  TAG_W-1:0] port_tag_d  [0:NSRC-1];
  reg [2*TAG_W-1:0] port_charged[0:NSRC-1];
  reg [2*TAG_W-1:0] port_add;
  reg [  TAG_W-1:0] port_level_d[ 0:NVC-1];
  reg [TAG_W-1:0] granted1, granted2;
  reg [ NSRC-1:0] port_lowest;
  reg [TAG_W-1:0] port_low_tag[0:NVC-1];
  reg [INV_W-1:0] port_low_inv[0:NVC-1];
  integer ts, tt;
  always @(*) begin
    for (ts = 0; ts < NVC; ts = ts + 1) begin
      port_low_tag[ts] = {TAG_W{1'b0}};
      port_low_inv[ts] = {INV_W{1'b0}};
    end
    for (ts = 0; ts < NSRC; ts = ts + 1) begin
      port_lowest[ts] = port_ready_q[ts] & ~LONE[ts];
      for (tt = 0; tt < NSRC; tt = tt + 1)
      if (port_ready_q[tt] && port_before_q[NSRC*tt+ts]) port_lowest[ts] = 1'b0;
      if (port_lowest[ts]) begin
        port_low_tag[SRC_VC[3*ts+:3]] = port_low_tag[SRC_VC[3*ts+:3]] | port_tag_q[ts];
        port_low_inv[SRC_VC[3*ts+:3]] = port_low_inv[SRC_VC[3*ts+:3]] |
            port_inv_q[SRC_PORT[2*ts+:2]];
      end
    end
    granted1 = {TAG_W{1'b0}};
    granted2 = {TAG_W{1'b0}};
    for (ts = 0; ts < NSRC; ts = ts + 1) begin
      if (pick1_q[ts] && !LONE[ts]) granted1 = granted1 | port_tag_q[ts];
      if (pick2_q[ts] && !LONE[ts]) granted2 = granted2 | port_tag_q[ts];
    end
    for (ts = 0; ts < NVC; ts = ts + 1)
    port_level_d[ts] = level_next_of(
      port_level_q[ts],
      granted1,
      |(pick1_q & ~LONE & vc_members(
        ts[2:0]
      )),
      granted2,
      |(pick2_q & ~LONE & vc_members(
        ts[2:0]))
    );
    for (ts = 0; ts < NSRC; ts = ts + 1) begin
      port_add =
          product_of(port_charge[ts], port_inv_q[SRC_PORT[2*ts+:2]], port_odd_q[SRC_PORT[2*ts+:2]]);
      port_charged[ts] = csa_of(port_tag_q[ts], port_add[0+:TAG_W], port_add[TAG_W+:TAG_W]);
      port_tag_d[ts] = tag_next_of(
        port_tag_q[ts],
        port_level_q[SRC_VC[3*ts+:3]],
        ~port_backlog_q[ts] | port_renew_q[SRC_PORT[2*ts+:2]],
        port_add
      );
    end
  end

  integer rs, rt;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rs = 0; rs < NSRC; rs = rs + 1) port_tag_q[rs] <= {TAG_W{1'b0}};
      for (rs = 0; rs < NVC; rs = rs + 1) port_level_q[rs] <= {TAG_W{1'b0}};
      for (rs = 0; rs < NSRC; rs = rs + 1)
      for (rt = 0; rt < NSRC; rt = rt + 1) port_before_q[NSRC*rs+rt] <= rs < rt;
      port_near_q <= {NSRC{1'b1}};
    end else if (lc_flush) begin
      for (rs = 0; rs < NSRC; rs = rs + 1) port_tag_q[rs] <= {TAG_W{1'b0}};
      for (rs = 0; rs < NVC; rs = rs + 1) port_level_q[rs] <= {TAG_W{1'b0}};
      for (rs = 0; rs < NSRC; rs = rs + 1)
      for (rt = 0; rt < NSRC; rt = rt + 1) port_before_q[NSRC*rs+rt] <= rs < rt;
      port_near_q <= {NSRC{1'b1}};
    end else begin
      for (rs = 0; rs < NSRC; rs = rs + 1)
      port_tag_q[rs] <= LONE[rs] ? {TAG_W{1'b0}} : port_tag_d[rs];
      for (rs = 0; rs < NVC; rs = rs + 1) port_level_q[rs] <= port_level_d[rs];
      for (rs = 0; rs < NSRC; rs = rs + 1) begin
        port_near_q[rs] <= LONE[rs] | ~|(port_ready_q & vc_members(
            SRC_VC[3*rs+:3]
        )) | near_of(
            port_charged[rs], port_low_tag[SRC_VC[3*rs+:3]], port_low_inv[SRC_VC[3*rs+:3]]
        );
        for (rt = 0; rt < NSRC; rt = rt + 1) begin
          if (rs == rt || SRC_VC[3*rs+:3] != SRC_VC[3*rt+:3]) port_before_q[NSRC*rs+rt] <= 1'b0;
          else if (rs < rt)
            port_before_q[NSRC*rs+rt] <= order_le(port_charged[rs], port_charged[rt]);
          else port_before_q[NSRC*rs+rt] <= ~order_le(port_charged[rt], port_charged[rs]);
        end
      end
    end
  end

endmodule
