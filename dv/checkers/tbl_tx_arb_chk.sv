// Transmit arbiter checker

module tbl_tx_arb_chk #(
    parameter int NSRC = 20,
    parameter int SRC_W = 5,
    parameter logic [NSRC*3-1:0] SRC_VC = '0,
    parameter logic [NSRC*2-1:0] SRC_PORT = '0
) (
    input logic clk,
    input logic rst_n,
    input logic lc_up,
    input logic lc_flush,
    input logic grant_room,
    input logic lead_short,
    input logic [NSRC-1:0] ok1,
    input logic [NSRC-1:0] ok2,
    input logic [NSRC-1:0] turn2,
    input logic [NSRC-1:0] desc_head_valid,
    input logic [NSRC-1:0] desc_next_valid,
    input logic [NSRC-1:0] desc_next2_valid,
    input logic [NSRC*2-1:0] desc_head_rows,
    input logic [NSRC*2-1:0] desc_next_rows,
    input logic [NSRC-1:0] desc_pop,
    input logic [NSRC-1:0] pick1,
    input logic [NSRC-1:0] pick2,
    input logic grant1,
    input logic grant2,
    input logic [1:0] gnt_valid_q,
    input logic [2*SRC_W-1:0] gnt_src_q,
    input logic [5:0] gnt_vc_q,
    input logic [1:0] gnt_pool_q,
    input logic [9:0] gnt_charge_q,
    input logic [63:0] cfg_vc_weight,
    input logic [15:0] vc_inv_q[8],
    input logic [15:0] port_inv_q[4],
    input logic [7:0] vc_backlog_q,
    input logic [7:0] vc_renew_q,
    input logic [7:0] vc_near_q,
    input logic [25:0] vc_tag_q[8],
    input logic [25:0] vc_level_q,
    input logic [25:0] port_tag_q[NSRC]
);

  localparam int TAG_W = 26;
  localparam logic [TAG_W-1:0] LEVEL_SPAN = 26'd2097152;
  // The order compares are exact while counters differ by less than half their
  // range. The rule holds them within LEVEL_SPAN of the service level, which
  // moves by less than twice that in a cycle.
  localparam int WINDOW = 1 << 24;

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (desc_pop & ~desc_head_valid) == '0)
  else $error("grant to a source with no complete message");

  // Queues pop one cycle after the grant
  logic [NSRC-1:0] granted;
  assign granted = (grant1 ? pick1 : '0) | (grant2 ? pick2 : '0);

  a_pop_enable :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop != '0 |-> $past(
      lc_up && grant_room && !lc_flush
  ))
  else $error("grant while the link is down, the aligner is full or a flush is on");

  a_pop_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 desc_pop == $past(granted))
  else $error("queue pop does not follow the grant by one cycle");

  // A grant behind a pop still in flight takes the second message
  a_grant_visible :
  assert property (@(posedge clk) disable iff (!rst_n)
      (granted & ~desc_pop & ~desc_head_valid) == '0 &&
      (granted & desc_pop & ~desc_next_valid) == '0)
  else $error("grant to a message that is not yet complete in its queue");

  a_pop_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(desc_pop) <= 2)
  else $error("more than two grants in one cycle");

  a_gnt_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_valid_q == 2'b11 |-> gnt_src_q[0+:SRC_W] != gnt_src_q[SRC_W+:SRC_W])
  else $error("two grants to one source in one cycle");

  a_gnt_order :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid_q[1] |-> gnt_valid_q[0])
  else $error("second grant without a first");

  // Order of two sources from the counters: the lower VC counter, on one VC the
  // lower port counter, ties to the lower index
  function automatic bit tag_before(input logic [TAG_W-1:0] a, input logic [TAG_W-1:0] b,
                                    input bit a_first);
    logic [TAG_W-1:0] diff;
    diff = b - a;
    return (diff == '0) ? a_first : !diff[TAG_W-1];
  endfunction

  function automatic int vc_of(input int s);
    return int'(SRC_VC[3*s+:3]);
  endfunction

  // Counters charged with the grants of the cycle, before they are held or
  // lifted, registered as the order sees them
  logic [TAG_W-1:0] vc_order_q[8];
  logic [TAG_W-1:0] port_order_q[NSRC];
  always @(posedge clk) begin
    for (int v = 0; v < 8; v++) begin
      logic [TAG_W-1:0] sum;
      sum = vc_tag_q[v];
      for (int g = 0; g < 2; g++)
      if (gnt_valid_q[g] && int'(gnt_vc_q[3*g+:3]) == v)
        sum += TAG_W'(gnt_charge_q[5*g+:5]) * TAG_W'(vc_inv_q[v]);
      vc_order_q[v] <= sum;
    end
    for (int s = 0; s < NSRC; s++) begin
      logic [TAG_W-1:0] sum;
      sum = port_tag_q[s];
      for (int g = 0; g < 2; g++)
      if (gnt_valid_q[g] && int'(gnt_src_q[SRC_W*g+:SRC_W]) == s)
        sum += TAG_W'(gnt_charge_q[5*g+:5]) * TAG_W'(port_inv_q[int'(SRC_PORT[2*s+:2])]);
      port_order_q[s] <= sum;
    end
  end

  function automatic bit src_before(input int a, input int b);
    if (vc_of(a) != vc_of(b))
      return tag_before(vc_order_q[vc_of(a)], vc_order_q[vc_of(b)], vc_of(a) < vc_of(b));
    return tag_before(port_order_q[a], port_order_q[b], a < b);
  endfunction

  function automatic int first_of(input logic [NSRC-1:0] set);
    int best = -1;
    for (int s = 0; s < NSRC; s++) if (set[s] && (best < 0 || src_before(s, best))) best = s;
    return best;
  endfunction

  // Check the picks against the charged counters of the last cycle
  // Leave two cycles after a reset or flush unchecked. A simulator that takes
  // the disable condition at its present value drops the first flag in the
  // cycle it guards, so a second one covers that cycle.
  logic first_cycle_q = 1'b1;
  logic settle_q = 1'b1;
  always @(posedge clk) begin
    first_cycle_q <= !rst_n || lc_flush;
    settle_q <= first_cycle_q;
  end

  // A source whose queue pops now offers its second message. It holds a second
  // grant back from the sources behind it while its queue holds a whole
  // message beyond the offer or the offer takes more than one row.
  logic [NSRC-1:0] hold;
  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      if (desc_pop[s]) hold[s] = desc_next2_valid[s] || desc_next_rows[2*s+:2] != 2'd1;
      else hold[s] = desc_next_valid[s] || desc_head_rows[2*s+:2] != 2'd1;
    end
  end

  function automatic logic held_back(input int k);
    for (int j = 0; j < NSRC; j++) if (ok1[j] && hold[j] && src_before(j, k)) return 1'b1;
    return 1'b0;
  endfunction

  int want1, want2;
  logic [NSRC-1:0] cand2;
  always_comb begin
    want1 = first_of(ok1);
    for (int k = 0; k < NSRC; k++) cand2[k] = ok2[k] && (turn2[k] || lead_short || !held_back(k));
    if (want1 >= 0) cand2[want1] = 1'b0;
    want2 = first_of(cand2);
  end

  a_pick1_made :
  assert property (@(posedge clk) disable iff (!rst_n) ok1 != '0 |-> $onehot(pick1))
  else $error("no first pick while a source can take a grant");

  a_pick1_first :
  assert property (@(posedge clk) disable iff (!rst_n || first_cycle_q || settle_q)
      ok1 != '0 |-> pick1 == (NSRC'(1) << want1))
  else $error("first pick is not the first source of ok1 in the counter order");

  a_pick2_first :
  assert property (@(posedge clk) disable iff (!rst_n || first_cycle_q || settle_q)
      pick2 == ((want2 >= 0) ? (NSRC'(1) << want2) : '0))
  else
    $error(
        "second pick is not the first source of ok2 after the first pick that is near, on a short lead or held back by no source ahead"
    );

  // Counters charge each grant its charge times the inverse weight of its VC
  function automatic logic [15:0] inverse_of(input logic [7:0] weight);
    int w = (weight == 0) ? 1 : int'(weight);
    return 16'((65536 + w) / (2 * w));
  endfunction

  // VCs with a source that could take a first grant in the last cycle
  logic [7:0] ready_q;
  always @(posedge clk) begin
    for (int v = 0; v < 8; v++) begin
      ready_q[v] <= 1'b0;
      for (int s = 0; s < NSRC; s++) if (ok1[s] && vc_of(s) == v) ready_q[v] <= 1'b1;
    end
  end

  // Lowest of those VCs, for the near bits
  logic [TAG_W-1:0] low_tag_q;
  logic [15:0] low_inv_q;
  logic any_ready_q;
  always @(posedge clk) begin
    int low;
    low = -1;
    for (int v = 0; v < 8; v++)
    if (ready_q[v] && (low < 0 || tag_before(vc_order_q[v], vc_order_q[low], v < low))) low = v;
    any_ready_q <= low >= 0;
    low_tag_q   <= (low >= 0) ? vc_tag_q[low] : '0;
    low_inv_q   <= (low >= 0) ? vc_inv_q[low] : '0;
  end

  int since_reset = 0;
  always @(posedge clk) since_reset <= rst_n ? since_reset + 1 : 0;

  for (genvar v = 0; v < 8; v++) begin : g_vc
    a_inverse :
    assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3)
        vc_inv_q[v] == inverse_of(
        $past(cfg_vc_weight[8*v+:8], 2)
    ))
    else
      $error(
          "VC %0d inverse weight %0d is not that of weight %0d",
          v,
          vc_inv_q[v],
          $past(
              cfg_vc_weight[8*v+:8], 2
          )
      );

    logic [TAG_W-1:0] add;
    always_comb begin
      add = '0;
      for (int g = 0; g < 2; g++)
      if (gnt_valid_q[g] && int'(gnt_vc_q[3*g+:3]) == v)
        add += TAG_W'(gnt_charge_q[5*g+:5]) * TAG_W'(vc_inv_q[int'(gnt_vc_q[3*g+:3])]);
    end

    logic [TAG_W-1:0] rel, low_rel;
    assign rel = vc_tag_q[v] - vc_level_q;
    assign low_rel = rel + LEVEL_SPAN;

    // Next counter if charged, held at either bound or lifted to the level
    logic [TAG_W-1:0] charged_q, floored_q, capped_q, lifted_q;
    logic may_floor_q, may_cap_q, may_lift_q, kept_q;
    always @(posedge clk) begin
      charged_q <= vc_tag_q[v] + add;
      floored_q <= vc_level_q - LEVEL_SPAN + add;
      capped_q <= vc_level_q + LEVEL_SPAN + add;
      lifted_q <= vc_level_q + add;
      may_floor_q <= low_rel[TAG_W-1];
      may_cap_q <= !rel[TAG_W-1] && rel >= LEVEL_SPAN;
      may_lift_q <= (!vc_backlog_q[v] || vc_renew_q[v]) && rel[TAG_W-1];
      kept_q <= vc_backlog_q[v] && !vc_renew_q[v];
    end

    logic [TAG_W-1:0] rel_low;
    assign rel_low = charged_q - low_tag_q;

    a_tag_step :
    assert property (@(posedge clk) disable iff (!rst_n || lc_flush || first_cycle_q || settle_q)
        vc_tag_q[v] == charged_q || (may_floor_q && vc_tag_q[v] == floored_q) ||
        (may_cap_q && vc_tag_q[v] == capped_q) || (may_lift_q && vc_tag_q[v] == lifted_q))
    else $error("VC %0d counter moved other than by its charge, a bound or a lift", v);

    // A backlogged VC is only held at a bound, never lifted to the level
    a_pull_idle :
    assert property (@(posedge clk) disable iff (!rst_n || lc_flush || first_cycle_q || settle_q)
        kept_q && vc_tag_q[v] != charged_q |->
        (may_floor_q && vc_tag_q[v] == floored_q) || (may_cap_q && vc_tag_q[v] == capped_q))
    else $error("backlogged VC %0d lifted to the level", v);

    a_tag_window :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(
        rel
    ) < WINDOW && $signed(
        rel
    ) > -WINDOW)
    else
      $error(
          "VC %0d counter %0d is out of the window around the level %0d", v, vc_tag_q[v], vc_level_q
      );

    a_near :
    assert property (@(posedge clk) disable iff (!rst_n || first_cycle_q || settle_q)
        vc_near_q[v] == (!any_ready_q || rel_low[TAG_W-1] || rel_low < (TAG_W'(low_inv_q) << 5)))
    else $error("VC %0d near bit does not match its counter", v);
  end

  // Port counters of one VC stay within the window of each other
  logic port_window_ok;
  always_comb begin
    port_window_ok = 1'b1;
    for (int a = 0; a < NSRC; a++)
    for (int b = 0; b < NSRC; b++)
    if (a != b && vc_of(
            a
        ) == vc_of(
            b
        ) && ($signed(
            port_tag_q[a] - port_tag_q[b]
        ) >= WINDOW || $signed(
            port_tag_q[a] - port_tag_q[b]
        ) <= -WINDOW))
      port_window_ok = 1'b0;
  end

  a_port_window :
  assert property (@(posedge clk) disable iff (!rst_n) port_window_ok)
  else $error("port counters of one VC out of the window of each other");

  // Count cycles of two grants, on one pool, second grants on a short lead and
  // second grants behind a first pick of one row with nothing more to send
  longint unsigned cover_short2 = 0;
  longint unsigned cover_after_last = 0;
  longint unsigned cover_two_grants = 0;
  longint unsigned cover_two_one_pool = 0;
  longint unsigned cover_floor = 0;
  wire same_pool = gnt_pool_q[0] == gnt_pool_q[1] &&
      (gnt_pool_q[0] || gnt_vc_q[2:0] == gnt_vc_q[5:3]);

  always @(posedge clk) begin
    if (rst_n && grant2 && (pick2 & ~turn2) != '0) begin
      if (lead_short) cover_short2 <= cover_short2 + 1;
      else cover_after_last <= cover_after_last + 1;
    end
    if (rst_n && gnt_valid_q == 2'b11) begin
      cover_two_grants <= cover_two_grants + 1;
      if (same_pool) cover_two_one_pool <= cover_two_one_pool + 1;
    end
  end

  final
    $display(
        "COVER %m: %0d cycles with two grants, %0d with two grants on one pool, %0d second grants on a short lead only, %0d behind a first pick of one row with nothing more",
        cover_two_grants,
        cover_two_one_pool,
        cover_short2,
        cover_after_last
    );

endmodule

bind tbl_tx_arb tbl_tx_arb_chk #(
    .NSRC(NSRC),
    .SRC_W(SRC_W),
    .SRC_VC(SRC_VC),
    .SRC_PORT(SRC_PORT)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lc_up           (lc_up),
    .lc_flush        (lc_flush),
    .grant_room      (grant_room),
    .lead_short      (lead_short),
    .ok1             (ok1),
    .ok2             (ok2),
    .turn2           (turn2),
    .desc_head_valid (desc_head_valid),
    .desc_next_valid (desc_next_valid),
    .desc_next2_valid(desc_next2_valid),
    .desc_head_rows  (desc_head_rows),
    .desc_next_rows  (desc_next_rows),
    .desc_pop        (desc_pop),
    .pick1           (pick1),
    .pick2           (pick2),
    .grant1          (grant1),
    .grant2          (grant2),
    .gnt_valid_q     (gnt_valid_q),
    .gnt_src_q       (gnt_src_q),
    .gnt_vc_q        (gnt_vc_q),
    .gnt_pool_q      (gnt_pool_q),
    .gnt_charge_q    (gnt_charge_q),
    .cfg_vc_weight   (cfg_vc_weight),
    .vc_inv_q        (vc_inv_q),
    .port_inv_q      (port_inv_q),
    .vc_backlog_q    (vc_backlog_q),
    .vc_renew_q      (vc_renew_q),
    .vc_near_q       (vc_near_q),
    .vc_tag_q        (vc_tag_q),
    .vc_level_q      (vc_level_q),
    .port_tag_q      (port_tag_q)
);
