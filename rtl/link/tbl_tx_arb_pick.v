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

    // Picks and what they draw on
    output reg [NSRC-1:0] pick1,
    output reg [NSRC-1:0] pick2,
    output reg [2:0] tier1,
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

  // Order every pair of sources by tier and index from the deficit bits, which
  // are ready early, so that each pick is one wide AND-OR behind the credit bits.
  // Column s of a matrix holds the sources that come before source s: in a
  // lower tier, in the same tier at a lower index, or in the same tier at a
  // higher index.
  reg [2:0] tier[0:NSRC-1];
  reg [NSRC-1:0] lower_tier[0:NSRC-1];
  reg [NSRC-1:0] same_below[0:NSRC-1];
  reg [NSRC-1:0] same_above[0:NSRC-1];
  integer ta, tb;
  always @(*) begin
    for (ta = 0; ta < NSRC; ta = ta + 1)
    tier[ta] = tier_of(vpos[ta], vrpos[ta], ppos[ta], prpos[ta]);
    for (tb = 0; tb < NSRC; tb = tb + 1) begin
      for (ta = 0; ta < NSRC; ta = ta + 1) begin
        lower_tier[tb][ta] = tier[ta] < tier[tb];
        same_below[tb][ta] = (tier[ta] == tier[tb]) && (ta < tb);
        same_above[tb][ta] = (tier[ta] == tier[tb]) && (ta > tb);
      end
    end
  end

  // The first grant is the lowest candidate of the first tier that has one.
  // The second grant must come from the same tier, or a source without deficit
  // would ride along whenever a single source is left with one, and its debt
  // would grow without bound. It is the highest candidate of that tier for a
  // second grant, unless that is the first grant itself. A source that can take
  // a second grant can take a first (ok2 implies ok1), so every candidate for a
  // second grant in the first grant's tier lies in that tier's first-grant set.
  integer ks;
  always @(*) begin
    for (ks = 0; ks < NSRC; ks = ks + 1) begin
      pick1[ks] = ok1[ks] & ~|(ok1 & (lower_tier[ks] | same_below[ks]));
      pick2[ks] = ok2[ks] & ~|(ok1 & lower_tier[ks]) & ~|(ok2 & same_above[ks]) &
          |(ok1 & same_below[ks]);
    end
  end

  // Gather what the picks draw on
  integer gs, gv;
  always @(*) begin
    tier1  = 3'd0;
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
      if (pick1[gs]) begin
        tier1 = tier1 | tier[gs];
        msg1  = msg1 | offer_msg[MSG_W*gs+:MSG_W];
      end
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
