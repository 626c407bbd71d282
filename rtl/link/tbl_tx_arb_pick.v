// Transmit arbiter pick

module tbl_tx_arb_pick #(
    parameter integer NSRC = 20,
    parameter [NSRC*3-1:0] SRC_VC = {NSRC{3'd0}},
    parameter integer NVC = 8,
    parameter integer MSG_W = 21
) (
    // Credit and deficit bits of every source
    input wire [NSRC-1:0] ok1,
    input wire [NSRC-1:0] res1,
    input wire [NSRC-1:0] ok2,
    input wire [NSRC-1:0] res2,
    input wire [NSRC-1:0] vpos,
    input wire [NSRC-1:0] vrpos,
    input wire [NSRC-1:0] ppos,
    input wire [NSRC-1:0] prpos,
    input wire [MSG_W*NSRC-1:0] offer_msg,

    // Round-robin start and a short grant lead
    input wire [NSRC-1:0] after,
    input wire lead_short,

    // Picks and what they draw on
    output reg [NSRC-1:0] pick1,
    output reg [NSRC-1:0] pick2,
    output reg top1,
    output reg later2,
    output reg [NVC-1:0] f_vc1,
    output reg [NVC-1:0] f_vc2,
    output reg [NVC-1:0] s_res1,
    output reg [NVC-1:0] s_res2,
    output reg [NVC-1:0] s_cap1,
    output reg [NVC-1:0] s_cap2,
    output reg s_sh1,
    output reg s_sh2,
    output reg s_any2,
    output reg [MSG_W-1:0] msg1,
    output reg [MSG_W-1:0] msg2
);

  // Best tier of a source from its deficit bits alone. Both levels positive
  // come first, then a port replenish within a positive class, then a class
  // replenish, then both. Within a replenish, sources that one quantum brings
  // above zero go first.
  function automatic [2:0] tier_of;
    input vc_pos;
    input vc_rpos;
    input port_pos;
    input port_rpos;
    begin
      if (vc_pos && port_pos) tier_of = 3'd0;
      else if (vc_pos && port_rpos) tier_of = 3'd1;
      else if (vc_pos) tier_of = 3'd2;
      else if (vc_rpos && port_pos) tier_of = 3'd3;
      else if (vc_rpos && port_rpos) tier_of = 3'd4;
      else if (vc_rpos) tier_of = 3'd5;
      else if (port_pos) tier_of = 3'd6;
      else tier_of = 3'd7;
    end
  endfunction

  // Source membership per VC
  function automatic [NSRC-1:0] vc_members;
    input [2:0] vc;
    integer i;
    begin
      for (i = 0; i < NSRC; i = i + 1) vc_members[i] = SRC_VC[3*i+:3] == vc;
    end
  endfunction

  wire [NSRC-1:0] in_vc[0:NVC-1];
  genvar gm;
  generate
    for (gm = 0; gm < NVC; gm = gm + 1) begin : g_members
      assign in_vc[gm] = vc_members(gm);
    end
  endgenerate

  // Order every pair of sources by tier, and within a tier round robin from
  // the first source after the pointer, from registered bits only, so that each
  // pick is a wide AND-OR behind the credit bits. Row s of ahead holds the
  // sources that come before source s, and row s of same_after those of its
  // tier that come after it.
  reg [2:0] tier[0:NSRC-1];
  reg [NSRC-1:0] lower_tier[0:NSRC-1];
  reg [NSRC-1:0] ahead[0:NSRC-1];
  reg [NSRC-1:0] same_before[0:NSRC-1];
  reg [NSRC-1:0] same_after[0:NSRC-1];
  reg [NSRC-1:0] top;
  reg same, turn_before;
  integer ta, tb;
  always @(*) begin
    for (ta = 0; ta < NSRC; ta = ta + 1) begin
      tier[ta] = tier_of(vpos[ta], vrpos[ta], ppos[ta], prpos[ta]);
      top[ta]  = vpos[ta] & ppos[ta];
    end
    for (tb = 0; tb < NSRC; tb = tb + 1) begin
      for (ta = 0; ta < NSRC; ta = ta + 1) begin
        same = tier[ta] == tier[tb];
        turn_before = (after[ta] & ~after[tb]) | ((after[ta] == after[tb]) & (ta < tb));
        lower_tier[tb][ta] = tier[ta] < tier[tb];
        ahead[tb][ta] = lower_tier[tb][ta] | (same & turn_before);
        same_before[tb][ta] = same & turn_before;
        same_after[tb][ta] = same & (ta != tb) & ~turn_before;
      end
    end
  end

  // The first grant is the first candidate in that order. The second comes from
  // the same tier where it can, as its last candidate, so that both picks are one
  // AND-OR deep. A source without deficit would otherwise ride along whenever a
  // single source is left with one, and its debt would grow without bound. Only
  // while the lead is short may it come from a later tier, as the first such
  // candidate, so that a source that cannot fill the link alone leaves no slots
  // empty and the best placed borrower pays for them. A source that can take a
  // second grant can take a first (ok2 implies ok1).
  reg [NSRC-1:0] same2, later, late_ok;
  integer ks;
  always @(*) begin
    for (ks = 0; ks < NSRC; ks = ks + 1) begin
      pick1[ks] = ok1[ks] & ~|(ok1 & ahead[ks]);
      later[ks] = |(ok1 & lower_tier[ks]);
      same2[ks] = ok2[ks] & ~later[ks] & ~|(ok2 & same_after[ks]) & |(ok1 & same_before[ks]);
    end
    late_ok = ok2 & later;
    for (ks = 0; ks < NSRC; ks = ks + 1)
    pick2[ks] = (|same2) ? same2[ks] : lead_short & late_ok[ks] & ~|(late_ok & ahead[ks]);
  end

  // Gather what the picks draw on
  integer gs, gv;
  always @(*) begin
    top1   = |(pick1 & top);
    later2 = |(pick2 & later);
    f_vc1  = {NVC{1'b0}};
    f_vc2  = {NVC{1'b0}};
    s_res1 = {NVC{1'b0}};
    s_res2 = {NVC{1'b0}};
    s_cap1 = {NVC{1'b0}};
    s_cap2 = {NVC{1'b0}};
    s_sh1  = |(pick1 & ~res1);
    s_sh2  = |(pick2 & ~res2);
    s_any2 = |pick2;
    msg1   = {MSG_W{1'b0}};
    msg2   = {MSG_W{1'b0}};
    for (gs = 0; gs < NSRC; gs = gs + 1) begin
      if (pick1[gs]) msg1 = msg1 | offer_msg[MSG_W*gs+:MSG_W];
      if (pick2[gs]) msg2 = msg2 | offer_msg[MSG_W*gs+:MSG_W];
    end
    for (gv = 0; gv < NVC; gv = gv + 1) begin
      f_vc1[gv]  = |(pick1 & in_vc[gv]);
      f_vc2[gv]  = |(pick2 & in_vc[gv]);
      s_res1[gv] = |(pick1 & in_vc[gv] & res1);
      s_res2[gv] = |(pick2 & in_vc[gv] & res2);
      s_cap1[gv] = |(pick1 & in_vc[gv] & ~res1);
      s_cap2[gv] = |(pick2 & in_vc[gv] & ~res2);
    end
  end

endmodule
