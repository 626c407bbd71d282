// Switch-port weighted share tests

  localparam int SHARE_FEED_DEPTH = 2;
  localparam int SHARE_PACED_DEPTH = 4;
  localparam int SHARE_PACE_UNIT = 1000;

  // Sources of instance 0 with one message length each, kept full or paced
  bit [NUM_VC-1:0] share_vcs = '0;
  int share_nslots[NUM_VC];
  int share_pace[NUM_VC];
  longint share_budget[NUM_VC];

  // Write requests on request VCs, responses on response VCs
  function automatic msg_t share_msg(int vc);
    bit [1:0] op;
    if (vc < 4) op = OP_WR_REQ;
    else op = (share_nslots[vc] == 1) ? OP_WR_RSP : OP_RD_RSP;
    return build_msg(0, vc, op, share_nslots[vc] - 1, 1'b0, 10'(fault_random()));
  endfunction

  // Feed a paced source by its budget of slots per 1,000 cycles
  always @(negedge clk) begin
    for (int v = 0; v < NUM_VC; v++) begin
      if (!share_vcs[v]) continue;
      if (share_pace[v] == 0) begin
        while (force_q[0][v].size() < SHARE_FEED_DEPTH) force_q[0][v].push_back(share_msg(v));
      end else begin
        share_budget[v] += longint'(share_pace[v]);
        if (share_budget[v] >= longint'(SHARE_PACE_UNIT * share_nslots[v]) &&
            force_q[0][v].size() < SHARE_PACED_DEPTH) begin
          force_q[0][v].push_back(share_msg(v));
          share_budget[v] -= longint'(SHARE_PACE_UNIT * share_nslots[v]);
        end
      end
    end
  end

  // Random weights and lengths on 4 to 8 VCs, shares checked against the reference
  task automatic test_share_random();
    bit [63:0] rng;
    int order[NUM_VC];
    int busy, paced, swap, pick, warmup, bits;
    int vc[], weight[], nslots[];
    real limit[], part[], at_capacity[], expected[], window_limit[];
    real weight_sum, offered, grants, cycles, total, measured_pct, expected_pct;
    bit [31:0] weight_lo, weight_hi;
    bit fills;
    string verdict;

    // Draw the busy VCs, their weights and their message lengths
    // A weight's octave is drawn first, so that 1 and 128 to 255 are as likely.
    rng = sw_rng_seed(4000);
    busy = rand_range(rng, 4, 8);
    foreach (order[v]) order[v] = v;
    for (int k = NUM_VC - 1; k > 0; k--) begin
      pick = rand_range(rng, 0, k);
      swap = order[k];
      order[k] = order[pick];
      order[pick] = swap;
    end
    vc = new[busy];
    weight = new[busy];
    nslots = new[busy];
    limit = new[busy];
    part = new[busy];
    weight_sum = 0.0;
    for (int k = 0; k < busy; k++) begin
      vc[k] = order[k];
      bits = rand_range(rng, 1, 8);
      weight[k] = rand_range(rng, 1 << (bits - 1), (1 << bits) - 1);
      nslots[k] = rand_range(rng, (vc[k] < 4) ? 2 : 1, MAX_SLOTS - 2);
      limit[k] = stream_slot_rate(nslots[k]);
      weight_sum += real'(weight[k]);
    end

    // Pace the one or two heaviest sources under their weighted part of the link
    foreach (part[k]) part[k] = link_slot_rate() * real'(weight[k]) / weight_sum;
    paced = rand_range(rng, 1, 2);
    for (int n = 0; n < paced; n++) begin
      pick = -1;
      foreach (part[k])
      if (share_pace[vc[k]] == 0 && (pick < 0 || weight[k] > weight[pick])) pick = k;
      share_pace[vc[pick]] = int'(real'(rand_range(rng, 20, 80)) / 100.0 *
                                 ((part[pick] < limit[pick]) ? part[pick] : limit[pick]) *
                                 real'(SHARE_PACE_UNIT));
      if (share_pace[vc[pick]] < 1) share_pace[vc[pick]] = 1;
      limit[pick] = real'(share_pace[vc[pick]]) / real'(SHARE_PACE_UNIT);
    end

    // Expected rates at the full link, and the grants they need
    fair_shares(link_slot_rate(), weight, limit, at_capacity);
    offered = 0.0;
    foreach (limit[k]) offered += limit[k];
    fills = offered >= link_slot_rate();
    grants = message_rate(at_capacity, nslots);
    weight_lo = 32'h0101_0101;
    weight_hi = 32'h0101_0101;
    for (int k = 0; k < busy; k++) begin
      share_nslots[vc[k]] = nslots[k];
      if (vc[k] < 4) weight_lo[8*vc[k]+:8] = 8'(weight[k]);
      else weight_hi[8*(vc[k]-4)+:8] = 8'(weight[k]);
    end
    $display(
        "%s settings: seed %0d, latency %0d, %0d VCs busy, VC_WEIGHT_LO %h, VC_WEIGHT_HI %h on instance 0, offered %0.3f slots per cycle against the link's %0.3f",
        test_name, seed_value(), ccfg[0].latency, busy, weight_lo, weight_hi, offered,
        link_slot_rate());
    for (int k = 0; k < busy; k++)
      $display(
          "%s source VC %0d: weight %0d, %0d-slot messages, %s, at most %0.3f slots per cycle, %0.3f at the full link (%0.2f%%)",
          test_name, vc[k], weight[k], nslots[k],
          (share_pace[vc[k]] == 0) ? "kept full" : $sformatf(
              "paced at %0d slots per %0d cycles", share_pace[vc[k]], SHARE_PACE_UNIT),
          limit[k], at_capacity[k], share_percent(at_capacity[k], link_slot_rate()));
    $display("%s reference: %0.3f messages per cycle at the full link, the arbiter grants %0d",
             test_name, grants, GRANTS_PER_CYCLE);
    if (grants > real'(GRANTS_PER_CYCLE))
      fail($sformatf(
           "the drawn sources need %0.3f grants per cycle, more than the reference's %0d", grants,
           GRANTS_PER_CYCLE));

    // Run the sources for the window of use case 4
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    apb_write(0, REG_VC_WEIGHT_LO, weight_lo);
    apb_write(0, REG_VC_WEIGHT_HI, weight_hi);
    foreach (share_budget[v]) share_budget[v] = 0;
    for (int k = 0; k < busy; k++) share_vcs[vc[k]] = 1'b1;
    warmup = 4 * ccfg[0].latency + 1000;
    wait_cycles(warmup);
    open_window();
    wait_cycles(SHARE_WINDOW_CYCLES);
    close_window();
    report_slots(test_name, 0, 1'b0);

    // Check each share against the fair shares of what the link carried
    cycles = real'(window_end - window_start);
    total = 0.0;
    window_limit = new[busy];
    for (int k = 0; k < busy; k++) begin
      total += real'(window_slots[0][vc[k]]);
      window_limit[k] = limit[k] * cycles;
    end
    if (total == 0.0) fail("no message slot delivered in the window");
    fair_shares(total, weight, window_limit, expected);
    for (int k = 0; k < busy; k++) begin
      measured_pct = share_percent(real'(window_slots[0][vc[k]]), total);
      expected_pct = share_percent(expected[k], total);
      verdict = share_within(measured_pct, expected_pct) ? "met" : "MISS";
      $display(
          "FIGURE %s VC %0d weight %0d, %0d-slot messages: %0.2f%% of message slots (%0d of %0.0f) in %0.0f cycles, expected %0.2f%%, off by %0.2f points (%0.2f%% of its share), target within %0.0f%% of its share: %s",
          test_name, vc[k], weight[k], nslots[k], measured_pct, window_slots[0][vc[k]], total,
          cycles, expected_pct, measured_pct - expected_pct,
          share_percent(measured_pct - expected_pct, expected_pct), SHARE_ALLOWANCE_PERCENT, verdict);
      if (verdict != "met")
        fail($sformatf(
             "VC %0d got %0.2f%% of the slots against a fair share of %0.2f%%",
             vc[k],
             measured_pct,
             expected_pct
             ));
    end

    // Check the link's use where the offered load can fill it
    if (fills) begin
      figure_min($sformatf("%s flit capacity used 0->1", test_name),
                 longint'(mon_end[0].slots_msg - mon_start[0].slots_msg),
                 15 * longint'(mon_end[0].flits - mon_start[0].flits), LINK_USE_TARGET);
      if (window_capacity() < LINK_USE_TARGET)
        fail($sformatf(
             "flit capacity used %0.2f%% against %0.0f%% with %0.3f slots per cycle offered",
             window_capacity(),
             LINK_USE_TARGET,
             offered
             ));
    end else begin
      $display(
          "FIGURE %s flit capacity used 0->1: %0.2f%%, not checked: the sources offer %0.2f%% of the link",
          test_name, window_capacity(), share_percent(offered, link_slot_rate()));
    end

    // Stop the sources and let every message arrive
    share_vcs = '0;
    for (int v = 0; v < NUM_VC; v++) while (force_q[0][v].size() > 0) @(posedge clk);
    drain(test_name);
    final_checks(1'b1);
  endtask
