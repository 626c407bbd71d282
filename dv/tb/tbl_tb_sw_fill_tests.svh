// Switch-port link fill tests

  localparam int FILL_WARMUP_CYCLES = 4000;

  // Sources of instance 0, fed by the share tests' feed
  int fill_vc[$];

  // Add a source with one message length, kept full (pace 0) or paced in slots per 1,000 cycles
  function automatic void fill_source(int vc, int nslots, int pace);
    fill_vc.push_back(vc);
    share_nslots[vc] = nslots;
    share_pace[vc]   = pace;
  endfunction

  // Name the messages that the share feed builds for a VC
  function automatic string fill_kind(int vc);
    if (vc < 4) return "write requests";
    return (share_nslots[vc] == 1) ? "write responses" : "read responses";
  endfunction

  // Run the sources against the weights and check the link's use and each share
  task automatic test_fill(int latency_cycles, bit [31:0] weight_lo, bit [31:0] weight_hi,
                           int warmup, int cycles);
    int busy;
    int weight[], nslots[];
    real limit[], at_link[], window_limit[], expected[];
    real offered, grants, total, measured_pct, expected_pct, capacity, window;
    string verdict;

    // Each source carries at most its pace, or else its stream's one beat a cycle
    busy = fill_vc.size();
    weight = new[busy];
    nslots = new[busy];
    limit = new[busy];
    offered = 0.0;
    foreach (fill_vc[k]) begin
      weight[k] = weight_of(weight_lo, weight_hi, fill_vc[k]);
      nslots[k] = share_nslots[fill_vc[k]];
      if (share_pace[fill_vc[k]] == 0) limit[k] = stream_slot_rate(share_nslots[fill_vc[k]]);
      else limit[k] = real'(share_pace[fill_vc[k]]) / real'(SHARE_PACE_UNIT);
      offered += limit[k];
    end
    fair_shares(link_slot_rate(), weight, limit, at_link);
    grants = message_rate(at_link, nslots);

    // Print the stimulus before traffic starts
    $display(
        "%s settings: seed %0d, latency %0d, VC_WEIGHT_LO %h, VC_WEIGHT_HI %h on instance 0, sinks always ready, offered %0.3f slots per cycle against the link's %0.3f, warm-up %0d cycles, window %0d cycles",
        test_name, seed_value(), ccfg[0].latency, weight_lo, weight_hi, offered, link_slot_rate(),
        warmup, cycles);
    foreach (fill_vc[k])
      $display(
          "%s source VC %0d: weight %0d, %0d-slot %s, %s, at most %0.3f slots per cycle, %0.3f at the full link (%0.2f%%)",
          test_name,
          fill_vc[k],
          weight[k],
          share_nslots[fill_vc[k]],
          fill_kind(
              fill_vc[k]
          ),
          (share_pace[fill_vc[k]] == 0) ? "kept full" : $sformatf(
              "paced at %0d slots per %0d cycles, at most %0d queued",
              share_pace[fill_vc[k]],
              SHARE_PACE_UNIT,
              SHARE_PACED_DEPTH
          ),
          limit[k],
          at_link[k],
          share_percent(
              at_link[k], link_slot_rate()
          )
      );
    $display("%s reference: %0.3f messages per cycle at the full link, the arbiter grants %0d",
             test_name, grants, GRANTS_PER_CYCLE);

    // Refuse a stimulus that the checks below do not apply to
    if (ccfg[0].latency != latency_cycles || ccfg[1].latency != latency_cycles)
      fail($sformatf(
           "the test needs a latency of %0d cycles each way, +latency gives %0d",
           latency_cycles,
           ccfg[0].latency
           ));
    if (offered < link_slot_rate())
      fail($sformatf(
           "the sources offer %0.3f slots per cycle, less than the link's %0.3f",
           offered,
           link_slot_rate()
           ));
    if (grants > real'(GRANTS_PER_CYCLE))
      fail($sformatf(
           "the sources need %0.3f grants per cycle, more than the reference's %0d",
           grants,
           GRANTS_PER_CYCLE
           ));

    // Start the sources and measure after the warm-up
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    apb_write(0, REG_VC_WEIGHT_LO, weight_lo);
    apb_write(0, REG_VC_WEIGHT_HI, weight_hi);
    foreach (share_budget[v]) share_budget[v] = 0;
    foreach (fill_vc[k]) share_vcs[fill_vc[k]] = 1'b1;
    $display("[cycle %0d] %s: sources started", cycle, test_name);
    wait_cycles(warmup);
    open_window();
    wait_cycles(cycles);
    close_window();
    report_slots(test_name, 0, 1'b0);

    // Check the link's use
    capacity = window_capacity();
    figure_min($sformatf("%s flit capacity used 0->1", test_name),
               longint'(mon_end[0].slots_msg - mon_start[0].slots_msg),
               15 * longint'(mon_end[0].flits - mon_start[0].flits), LINK_USE_TARGET);
    if (capacity < LINK_USE_TARGET)
      fail($sformatf(
           "flit capacity used %0.2f%% against %0.0f%% with %0.3f slots per cycle offered",
           capacity,
           LINK_USE_TARGET,
           offered
           ));

    // Check each share against the weighted max-min shares of what the link carried
    window = real'(window_end - window_start);
    total = 0.0;
    window_limit = new[busy];
    foreach (fill_vc[k]) begin
      total += real'(window_slots[0][fill_vc[k]]);
      window_limit[k] = limit[k] * window;
    end
    if (total == 0.0) fail("no message slot delivered in the window");
    fair_shares(total, weight, window_limit, expected);
    foreach (fill_vc[k]) begin
      measured_pct = share_percent(real'(window_slots[0][fill_vc[k]]), total);
      expected_pct = share_percent(expected[k], total);
      verdict = (total > 0.0 && share_within(measured_pct, expected_pct)) ? "met" : "MISS";
      $display(
          "FIGURE %s VC %0d weight %0d, %0d-slot messages: %0.2f%% of message slots (%0d of %0.0f) in %0.0f cycles, expected %0.2f%% (%0.2f%% at the full link), off by %0.2f points (%0.2f%% of its share), target within %0.0f%% of its share: %s",
          test_name, fill_vc[k], weight[k], share_nslots[fill_vc[k]], measured_pct,
          window_slots[0][fill_vc[k]], total, window, expected_pct, share_percent(
          at_link[k], link_slot_rate()), measured_pct - expected_pct, share_percent(
          measured_pct - expected_pct, expected_pct), SHARE_ALLOWANCE_PERCENT, verdict);
      if (verdict != "met")
        fail($sformatf(
             "VC %0d got %0.2f%% of the slots against a weighted max-min share of %0.2f%%",
             fill_vc[k],
             measured_pct,
             expected_pct
             ));
    end

    // Stop the sources and check that every message arrived whole and in order
    share_vcs = '0;
    for (int v = 0; v < NUM_VC; v++) while (force_q[0][v].size() > 0) @(posedge clk);
    drain(test_name);
    final_checks(1'b1);
  endtask

  // Short responses at weight 62 beside long messages, L = 400
  task automatic test_fill_short_w62_l400();
    fill_source(4, 1, 570);
    fill_source(1, 17, 383);
    fill_source(0, 11, 0);
    fill_source(6, 9, 0);
    fill_source(2, 4, 0);
    test_fill(400, 32'h0101_0D01, 32'h0102_013E, FILL_WARMUP_CYCLES, window);
  endtask

  // Short responses at weight 62 beside two long write streams, L = 100
  task automatic test_fill_short_w62_l100();
    fill_source(4, 1, 570);
    fill_source(0, 11, 0);
    fill_source(2, 4, 0);
    test_fill(100, 32'h0101_0101, 32'h0101_013E, FILL_WARMUP_CYCLES, window);
  endtask
