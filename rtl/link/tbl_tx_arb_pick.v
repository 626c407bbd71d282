// Transmit arbiter pick

module tbl_tx_arb_pick #(
    parameter integer NSRC = 20,
    parameter [NSRC*3-1:0] SRC_VC = {NSRC{3'd0}},
    parameter integer NVC = 8,
    parameter integer MSG_W = 21
) (
    // Credit bits and order of every source
    input wire [NSRC-1:0] ok1,
    input wire [NSRC-1:0] res1,
    input wire [NSRC-1:0] ok2,
    input wire [NSRC-1:0] res2,
    input wire [NSRC-1:0] turn2,
    input wire [NSRC-1:0] hold2,
    input wire lead_short,
    input wire [NSRC*NSRC-1:0] ahead,
    input wire [MSG_W*NSRC-1:0] offer_msg,

    // Picks and what they draw on
    output reg [NSRC-1:0] pick1,
    output reg [NSRC-1:0] pick2,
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

  // The first grant is the first source in the order that can take one. The
  // second is the first source after it that can take a second grant and is
  // near the service level, or any such source while the lead is short or
  // while no source ahead of it that can take a grant holds it back. The
  // first pick then offers one row and has nothing more to send, so the second
  // is the grant that a one-grant arbiter would make next. A source with a
  // source of ok1 ahead of it is not the first pick, so both picks are AND-OR
  // terms of the credit bits and the registered order.
  reg [NSRC-1:0] free2, behind1, blocked2, cand2;
  integer ks;
  always @(*) begin
    free2 = turn2 | {NSRC{lead_short}};
    for (ks = 0; ks < NSRC; ks = ks + 1) begin
      behind1[ks] = |(ok1 & ahead[NSRC*ks+:NSRC]);
      blocked2[ks] = ~free2[ks] & |(ok1 & hold2 & ahead[NSRC*ks+:NSRC]);
      pick1[ks] = ok1[ks] & ~behind1[ks];
    end
    cand2 = ok2 & behind1 & ~blocked2;
    for (ks = 0; ks < NSRC; ks = ks + 1) pick2[ks] = cand2[ks] & ~|(cand2 & ahead[NSRC*ks+:NSRC]);
  end

  // Gather what the picks draw on
  integer gs, gv;
  always @(*) begin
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
