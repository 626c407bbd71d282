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
  localparam integer DEF_W = 14;
  localparam signed [DEF_W-1:0] DEF_FLOOR = -14'sd4096;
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

  // Keep two sign bits per deficit, positive now and positive after one more
  // quantum. The port level only orders the ports of one VC, so a source alone
  // on its VC takes its port bits as set. While a replenish is being applied its result is not yet in the
  // registers, so the second bit stands in for the first. The positive bit is
  // registered with that stand-in already applied, so the tiers start from flops.
  reg [NVC-1:0] vc_pos_q, vc_rpos_q;
  reg [NSRC-1:0] port_pos_q, port_rpos_q;
  reg gnt_repl_vc_q;
  reg [NVC-1:0] gnt_repl_port_q;
  reg [NSRC-1:0] vpos, vrpos, ppos, prpos;
  integer ps;
  always @(*) begin
    for (ps = 0; ps < NSRC; ps = ps + 1) begin
      vpos[ps]  = vc_pos_q[SRC_VC[3*ps+:3]];
      vrpos[ps] = vc_rpos_q[SRC_VC[3*ps+:3]];
      ppos[ps]  = port_pos_q[ps] | LONE[ps];
      prpos[ps] = port_rpos_q[ps] | LONE[ps];
    end
  end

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

  // Find the picks
  wire [NSRC-1:0] pick1, pick2;
  wire top1, later2;
  reg [NSRC-1:0] after_q;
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
      .vpos      (vpos),
      .vrpos     (vrpos),
      .ppos      (ppos),
      .prpos     (prpos),
      .offer_msg (offer_msg),
      .after     (after_q),
      .lead_short(lead_short),
      .pick1     (pick1),
      .pick2     (pick2),
      .top1      (top1),
      .later2    (later2),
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

  // Grant only while the link is up and the aligner has room. The last tier
  // holds every candidate, so a first grant is made whenever any source can.
  wire enable = lc_up & grant_room & ~lc_flush;
  wire grant1 = enable & |ok1;
  wire grant2 = enable & s_any2;

  // Pop the queues from the registered grants
  assign desc_pop = popped_q;

  // Draw a grant on the shared pool when its reserved pool does not cover it
  wire pool1 = s_sh1;
  wire pool2 = s_sh2;

  // Refill the levels of a group (all VCs, or the ports of one VC) once no
  // backlogged source of the group has a positive level. A source is backlogged
  // while it offers a whole message or is writing one, so a positive source
  // whose next message is still arriving keeps its turn. At the VC level a
  // whole message that its credit has not covered since the last cycle does not
  // count, so a VC stalled by its consumer cannot hold the others back. One that
  // its own cap still covers counts, so a full shared pool does not refill the
  // VC just granted while the others wait for the pool. Skip the
  // cycle after a refill because the positive bits lag by one cycle.
  reg [NSRC-1:0] offer_seen_q;
  wire [NSRC-1:0] backlog = stay_valid | desc_open;
  wire [NSRC-1:0] vc_backlog = ok1 | cap1 | (stay_valid & ~offer_seen_q) | desc_open;
  wire refill_on = lc_up & ~lc_flush;
  wire repl_vc_d = refill_on & ~gnt_repl_vc_q & (|vc_backlog) & ~|(vc_backlog & vpos);
  reg [NVC-1:0] repl_port_d;
  integer rg;
  always @(*) begin
    for (rg = 0; rg < NVC; rg = rg + 1)
    repl_port_d[rg] = refill_on & ~gnt_repl_port_q[rg] &
        (|(backlog & vc_members(rg[2:0]))) & ~|(backlog & vc_members(rg[2:0]) & ppos);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) offer_seen_q <= {NSRC{1'b0}};
    else if (lc_flush) offer_seen_q <= {NSRC{1'b0}};
    else offer_seen_q <= stay_valid;
  end

  // Move the round-robin pointer to the first grant of a cycle outside tier 0,
  // but never to a second grant from the first one's tier. It moves a cycle
  // late, from the registered picks, to keep the prefix off the pick path.
  reg top1_q, later2_q;
  wire [NSRC-1:0] turn_src = (|pick1_q & ~top1_q) ? pick1_q : (later2_q ? pick2_q : {NSRC{1'b0}});
  reg [NSRC-1:0] after_d;
  integer ad;
  always @(*) begin
    after_d[0] = 1'b0;
    for (ad = 1; ad < NSRC; ad = ad + 1) after_d[ad] = after_d[ad-1] | turn_src[ad-1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_q <= {NSRC{1'b0}};
    else if (lc_flush) after_q <= {NSRC{1'b0}};
    else if (|turn_src) after_q <= after_d;
  end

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
      gnt_repl_vc_q <= 1'b0;
      gnt_repl_port_q <= {NVC{1'b0}};
      pick1_q <= {NSRC{1'b0}};
      pick2_q <= {NSRC{1'b0}};
      top1_q <= 1'b0;
      later2_q <= 1'b0;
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
      gnt_repl_vc_q <= repl_vc_d;
      gnt_repl_port_q <= repl_port_d;
      // A pick is empty when its grant is not made, so only the enable gates it
      pick1_q <= enable ? pick1 : {NSRC{1'b0}};
      pick2_q <= enable ? pick2 : {NSRC{1'b0}};
      top1_q <= top1;
      later2_q <= enable & later2;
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

  // Quanta in slots, a weight of 0 taken as 1
  function automatic [7:0] weight_or_one;
    input [7:0] weight;
    begin
      weight_or_one = {weight[7:1], weight[0] | ~|weight};
    end
  endfunction

  // Register the weights, so the deficit sums start from flops
  reg [63:0] vc_weight_q;
  reg [31:0] port_weight_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_weight_q   <= {8{8'd1}};
      port_weight_q <= {4{8'd1}};
    end else begin
      vc_weight_q   <= cfg_vc_weight;
      port_weight_q <= cfg_port_weight;
    end
  end

  reg signed [DEF_W-1:0] vc_quantum  [ 0:NVC-1];
  reg signed [DEF_W-1:0] port_quantum[0:NSRC-1];
  integer qv, qs;
  always @(*) begin
    for (qv = 0; qv < NVC; qv = qv + 1)
    vc_quantum[qv] = $signed({2'b00, weight_or_one(vc_weight_q[8*qv+:8]), 4'd0});
    for (qs = 0; qs < NSRC; qs = qs + 1)
    port_quantum[qs] = $signed({2'b00, weight_or_one(port_weight_q[8*SRC_PORT[2*qs+:2]+:8]), 4'd0});
  end

  // Next deficit of one level, formed with the refill and the look-ahead sum in
  // parallel. Both levels clamp at a floor of one largest quantum. A source that
  // borrowed beside a positive one repays its debt in later rounds, and only one
  // that keeps borrowing beside a source that cannot use its share has the rest
  // forgiven.
  function automatic [DEF_W+1:0] deficit_next;
    input signed [DEF_W-1:0] deficit;
    input [5:0] charge;
    input signed [DEF_W-1:0] quantum;
    input refill;
    reg signed [DEF_W-1:0] base, plus1, plus2, next;
    reg next_rpos;
    begin
      base = deficit - $signed({{(DEF_W - 6) {1'b0}}, charge});
      plus1 = base + quantum;
      plus2 = plus1 + quantum;
      next = (refill && deficit <= 0) ? plus1 : base;
      next_rpos = (refill && deficit <= 0) ? (plus2 > 0) : (plus1 > 0);
      if (next < DEF_FLOOR) begin
        next = DEF_FLOOR;
        next_rpos = quantum > -DEF_FLOOR;
      end
      deficit_next = {next > 0, next_rpos, next};
    end
  endfunction

  // Class deficits
  reg signed [DEF_W-1:0] vc_def_q[0:NVC-1];
  reg [DEF_W+1:0] vc_next[0:NVC-1];
  reg [5:0] vc_charge;
  integer dv, dg;
  always @(*) begin
    for (dv = 0; dv < NVC; dv = dv + 1) begin
      vc_charge = 6'd0;
      for (dg = 0; dg < 2; dg = dg + 1)
      if (gnt_valid_q[dg] && gnt_vc_q[3*dg+:3] == dv[2:0])
        vc_charge = vc_charge + {1'b0, gnt_charge_q[5*dg+:5]};
      vc_next[dv] = deficit_next(vc_def_q[dv], vc_charge, vc_quantum[dv], gnt_repl_vc_q);
    end
  end

  integer rv;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rv = 0; rv < NVC; rv = rv + 1) vc_def_q[rv] <= {DEF_W{1'b0}};
      vc_pos_q  <= {NVC{1'b0}};
      vc_rpos_q <= {NVC{1'b0}};
    end else if (lc_flush) begin
      for (rv = 0; rv < NVC; rv = rv + 1) vc_def_q[rv] <= {DEF_W{1'b0}};
      vc_pos_q  <= {NVC{1'b0}};
      vc_rpos_q <= {NVC{1'b0}};
    end else begin
      for (rv = 0; rv < NVC; rv = rv + 1) begin
        vc_def_q[rv]  <= vc_next[rv][DEF_W-1:0];
        vc_rpos_q[rv] <= vc_next[rv][DEF_W];
        vc_pos_q[rv]  <= vc_next[rv][DEF_W+1] | (repl_vc_d & vc_next[rv][DEF_W]);
      end
    end
  end

  // Port deficits, one per source
  reg signed [DEF_W-1:0] port_def_q[0:NSRC-1];
  reg [DEF_W+1:0] port_next[0:NSRC-1];
  reg [5:0] port_charge;
  integer ds;
  always @(*) begin
    for (ds = 0; ds < NSRC; ds = ds + 1) begin
      port_charge = pick1_q[ds] ? {1'b0, gnt_charge_q[4:0]} :
          (pick2_q[ds] ? {1'b0, gnt_charge_q[9:5]} : 6'd0);
      port_next[ds] = deficit_next(port_def_q[ds], port_charge, port_quantum[ds],
                                   gnt_repl_port_q[SRC_VC[3*ds+:3]]);
    end
  end

  integer rs;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rs = 0; rs < NSRC; rs = rs + 1) port_def_q[rs] <= {DEF_W{1'b0}};
      port_pos_q  <= {NSRC{1'b0}};
      port_rpos_q <= {NSRC{1'b0}};
    end else if (lc_flush) begin
      for (rs = 0; rs < NSRC; rs = rs + 1) port_def_q[rs] <= {DEF_W{1'b0}};
      port_pos_q  <= {NSRC{1'b0}};
      port_rpos_q <= {NSRC{1'b0}};
    end else begin
      for (rs = 0; rs < NSRC; rs = rs + 1) begin
        port_def_q[rs] <= port_next[rs][DEF_W-1:0];
        port_rpos_q[rs] <= port_next[rs][DEF_W];
        port_pos_q[rs] <= port_next[rs][DEF_W+1] |
            (repl_port_d[SRC_VC[3*rs+:3]] & port_next[rs][DEF_W]);
      end
    end
  end

endmodule
