// Switch-port fault tests

  localparam bit [11:0] FAULT_REG_LINK_CTRL = 12'h004;
  localparam bit [11:0] FAULT_REG_INIT_QUIET = 12'h080;
  localparam bit [11:0] FAULT_REG_CNT_PROTOCOL = 12'h114;
  localparam int FAULT_BUFFER_SLOTS = 8192;
  localparam int FAULT_STREAM_SLOTS = 40;
  localparam int FAULT_SHARED_SLOTS = 7552;
  localparam int FAULT_COUNTER_WRAP = 8192;
  localparam int FAULT_FEED_DEPTH = 2;
  localparam int FAULT_PACED_DEPTH = 4;

  bit [63:0] fault_rng = 64'h1;
  bit fault_rng_ready = 1'b0;

  // Sources fed by the test: kept full, or paced to a rate in slots per 100 cycles
  bit [NUM_VC-1:0] feed_vcs = '0;
  int feed_min_data[NUM_VC];
  int feed_max_data[NUM_VC];
  int feed_rate = 0;
  int feed_budget = 0;
  bit feed_have_next = 1'b0;
  int feed_next_vc = 0;
  msg_t feed_next;

  function automatic int fault_range(int low, int high);
    if (!fault_rng_ready) begin
      fault_rng = sw_rng_seed(3000);
      fault_rng_ready = 1'b1;
    end
    return rand_range(fault_rng, low, high);
  endfunction

  function automatic bit [63:0] fault_random();
    void'(fault_range(0, 1));
    return rng_next(fault_rng);
  endfunction

  // Build one well-formed message from instance inst with the given shape and tag
  function automatic msg_t build_msg(int inst, int vc, bit [1:0] op, int ndata, bit partial,
                                     bit [9:0] tag);
    msg_t m;
    bit [127:0] header;
    bit [255:0] strobe;
    int nstrb, first_slot;
    nstrb = partial ? ((ndata > 8) ? 2 : 1) : 0;
    first_slot = fault_range(0, 16 - ndata);

    header = '0;
    header[1:0] = op;
    header[4:2] = 3'(vc);
    header[10:6] = 5'(ndata);
    header[11] = partial;
    header[13:12] = 2'(fault_random());
    header[23:14] = tag;
    header[31:24] = die_id[inst];
    header[39:32] = die_id[1-inst];
    if (op == OP_RD_RSP || op == OP_WR_RSP) header[41:40] = 2'(fault_random());
    header[95:48] = {40'(fault_random()), 4'(first_slot), 4'h0};

    m = '0;
    m.slot[0] = header;
    m.nslots = 1 + nstrb + ndata;

    // Keep a written byte in every covered slot and skip at least one byte
    strobe = '0;
    if (partial) begin
      for (int d = 0; d < ndata; d++) strobe[16*d+:16] = 16'(fault_random()) | 16'h0001;
      strobe[16*fault_range(0, ndata-1)+1] = 1'b0;
    end
    for (int k = 0; k < nstrb; k++) m.slot[1+k] = strobe[128*k+:128];

    for (int d = 0; d < ndata; d++) begin
      bit [127:0] data;
      data = {fault_random(), fault_random()};
      if (partial) for (int b = 0; b < 16; b++) if (!strobe[16*d+b]) data[8*b+:8] = 8'h00;
      m.slot[1+nstrb+d] = data;
    end
    m.accept_cycle = -1;
    return m;
  endfunction

  // Write requests on request VCs and read responses on response VCs
  function automatic msg_t feed_msg(int vc);
    return build_msg(
        0,
        vc,
        (vc < 4) ? OP_WR_REQ : OP_RD_RSP,
        fault_range(
            feed_min_data[vc], feed_max_data[vc]
        ),
        1'b0,
        10'(fault_random())
    );
  endfunction

  function automatic void feed(bit [NUM_VC-1:0] vcs, int min_data, int max_data, int rate);
    for (int v = 0; v < NUM_VC; v++) begin
      feed_min_data[v] = min_data;
      feed_max_data[v] = max_data;
    end
    feed_rate = rate;
    feed_budget = 0;
    feed_have_next = 1'b0;
    feed_vcs = vcs;
  endfunction

  // Feed the sources of instance 0
  always @(negedge clk) begin
    if (feed_vcs != 0 && feed_rate == 0) begin
      for (int v = 0; v < NUM_VC; v++)
      if (feed_vcs[v])
        while (force_q[0][v].size() < FAULT_FEED_DEPTH) force_q[0][v].push_back(feed_msg(v));
    end else if (feed_vcs != 0) begin
      feed_budget += feed_rate;
      if (feed_budget > 100 * 4 * MAX_SLOTS) feed_budget = 100 * 4 * MAX_SLOTS;
      if (!feed_have_next) begin
        do feed_next_vc = fault_range(0, NUM_VC - 1); while (!feed_vcs[feed_next_vc]);
        feed_next = feed_msg(feed_next_vc);
        feed_have_next = 1'b1;
      end
      if (feed_budget >= 100 * feed_next.nslots &&
          force_q[0][feed_next_vc].size() < FAULT_PACED_DEPTH) begin
        force_q[0][feed_next_vc].push_back(feed_next);
        feed_budget -= 100 * feed_next.nslots;
        feed_have_next = 1'b0;
      end
    end
  end

  function automatic void stop_feed();
    feed_vcs = '0;
  endfunction

  function automatic int weight_of(bit [31:0] weight_lo, bit [31:0] weight_hi, int vc);
    return (vc < 4) ? int'(weight_lo[8*vc+:8]) : int'(weight_hi[8*(vc-4)+:8]);
  endfunction

  // Flit capacity used on 0->1 in the last window
  function automatic real window_capacity();
    longint used, total;
    used  = longint'(mon_end[0].slots_msg - mon_start[0].slots_msg);
    total = 15 * longint'(mon_end[0].flits - mon_start[0].flits);
    return percent(used, total);
  endfunction

  // Read every counter once and compare CNT_PROTOCOL, the others must be zero
  task automatic check_counters(int protocol[NUM_INST]);
    bit [31:0] count[6];
    for (int i = 0; i < NUM_INST; i++) begin
      read_counters(i, count);
      $display(
          "FIGURE %s instance %0d counters: CRC %0d, SEQ %0d, REPLAY %0d, TIMEOUT %0d, SYNC %0d, PROTOCOL %0d (expected %0d)",
          test_name, i, count[0], count[1], count[2], count[3], count[4], count[5], protocol[i]);
      for (int c = 0; c < 5; c++)
      if (count[c] != 0)
        fail($sformatf(
             "instance %0d: counter at %h reads %0d on a clean channel",
             i,
             REG_CNT_CRC + 12'(4 * c),
             count[c]
             ));
      if (count[5] != 32'(protocol[i]))
        fail($sformatf("instance %0d: CNT_PROTOCOL %0d, expected %0d", i, count[5], protocol[i]));
    end
  endtask

  // Shares of the message slots that the peer took in the window against the weighted
  // max-min shares of what it took, each stream carrying at most its one beat a cycle
  function automatic void check_vc_shares(string label, bit [NUM_VC-1:0] vcs,
                                          bit [31:0] weight_lo, bit [31:0] weight_hi, int nslots);
    int vc[$];
    int weight[];
    real limit[], expected[], at_link[];
    real cycles, total, share, target, deviation;
    string verdict;
    for (int v = 0; v < NUM_VC; v++) if (vcs[v]) vc.push_back(v);
    weight = new[vc.size()];
    limit = new[vc.size()];
    cycles = real'(window_end - window_start);
    total = 0.0;
    foreach (vc[k]) begin
      weight[k] = weight_of(weight_lo, weight_hi, vc[k]);
      limit[k]  = stream_slot_rate(nslots) * cycles;
      total += real'(window_slots[0][vc[k]]);
    end
    if (total == 0.0) begin
      fail("no message slot delivered in the window");
      return;
    end
    fair_shares(total, weight, limit, expected);
    fair_shares(link_slot_rate() * cycles, weight, limit, at_link);

    // A weight of 0 counts as 1
    foreach (vc[k]) begin
      share = share_percent(real'(window_slots[0][vc[k]]), total);
      target = share_percent(expected[k], total);
      deviation = share_percent(share - target, target);
      verdict = share_within(share, target) ? "met" : "MISS";
      $display(
          "FIGURE %s VC %0d weight %0d: %0.3f%% of message slots (%0d of %0.0f), expected %0.3f%% (%0.3f%% at the full link), off by %0.3f points (%0.2f%% of its share), target within %0.0f%% of its share (%0.1f to %0.1f slots): %s",
          label, vc[k], weight[k], share, window_slots[0][vc[k]], total, target,
          share_percent(at_link[k], link_slot_rate() * cycles), share - target, deviation,
          WEIGHT_TOLERANCE, expected[k] * (1.0 - WEIGHT_TOLERANCE / 100.0),
          expected[k] * (1.0 + WEIGHT_TOLERANCE / 100.0), verdict);
      if (verdict != "met")
        fail($sformatf(
             "VC %0d got %0.2f%% of the slots against a weighted share of %0.2f%%",
             vc[k],
             share,
             target
             ));
    end
    $display("FIGURE %s flit capacity used 0->1: %0.2f%%", label, window_capacity());
  endfunction

  // Saturated streams of instance 0 against the VC weights
  task automatic test_fault_weights(bit [NUM_VC-1:0] vcs, bit [31:0] weight_lo,
                                    bit [31:0] weight_hi, int ndata, int warmup, int cycles);
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    apb_write(0, REG_VC_WEIGHT_LO, weight_lo);
    apb_write(0, REG_VC_WEIGHT_HI, weight_hi);
    $display(
        "%s settings: VC_WEIGHT_LO %h, VC_WEIGHT_HI %h on instance 0, VCs %b kept full with %0d-slot messages, warm-up %0d cycles, window %0d cycles, latency %0d",
        test_name, weight_lo, weight_hi, vcs, 1 + ndata, warmup, cycles, ccfg[0].latency);

    feed(vcs, ndata, ndata, 0);
    wait_cycles(warmup);
    open_window();
    wait_cycles(cycles);
    close_window();
    report_slots(test_name, 0, 1'b0);
    check_vc_shares(test_name, vcs, weight_lo, weight_hi, 1 + ndata);

    stop_feed();
    drain(test_name);
    final_checks(1'b1);
  endtask

  // Weights rewritten under saturated traffic, the shares measured from a few cycles after
  // the write. The window opens once the messages granted before the write can have reached
  // the peer (2L + 100 cycles), so that it holds only grants made under the new weights.
  task automatic test_fault_weight_change(bit [NUM_VC-1:0] vcs, bit [31:0] first_lo,
                                          bit [31:0] first_hi, bit [31:0] second_lo,
                                          bit [31:0] second_hi, int ndata, int warmup,
                                          int first_cycles, int second_cycles);
    int settle;
    longint settle_slots[NUM_VC];
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    apb_write(0, REG_VC_WEIGHT_LO, first_lo);
    apb_write(0, REG_VC_WEIGHT_HI, first_hi);
    settle = 2 * ccfg[0].latency + 100;
    $display(
        "%s settings: VC_WEIGHT_LO %h, VC_WEIGHT_HI %h on instance 0, VCs %b kept full with %0d-slot messages, warm-up %0d cycles, first window %0d cycles, latency %0d",
        test_name, first_lo, first_hi, vcs, 1 + ndata, warmup, first_cycles, ccfg[0].latency);

    // Run the first weights
    feed(vcs, ndata, ndata, 0);
    wait_cycles(warmup);
    open_window();
    wait_cycles(first_cycles);
    close_window();
    report_slots({test_name, " before the change"}, 0, 1'b0);
    for (int v = 0; v < NUM_VC; v++)
      if (vcs[v])
        $display("%s before the change: VC %0d weight %0d, %0d message slots",
                 test_name, v, weight_of(first_lo, first_hi, v), window_slots[0][v]);

    // Rewrite the weights and let the earlier grants arrive
    apb_write(0, REG_VC_WEIGHT_LO, second_lo);
    apb_write(0, REG_VC_WEIGHT_HI, second_hi);
    $display("[cycle %0d] %s: VC_WEIGHT_LO %h and VC_WEIGHT_HI %h written under traffic, window opens in %0d cycles",
             cycle, test_name, second_lo, second_hi, settle);
    open_window();
    wait_cycles(settle);
    close_window();
    for (int v = 0; v < NUM_VC; v++) settle_slots[v] = window_slots[0][v];

    // Measure the second weights
    open_window();
    wait_cycles(second_cycles);
    close_window();
    report_slots(test_name, 0, 1'b0);
    for (int v = 0; v < NUM_VC; v++)
      if (vcs[v])
        $display("%s VC %0d: %0d message slots delivered in the %0d cycles before the window",
                 test_name, v, settle_slots[v], settle);
    check_vc_shares(test_name, vcs, second_lo, second_hi, 1 + ndata);

    stop_feed();
    drain(test_name);
    final_checks(1'b1);
  endtask

  // Read requests of 1 slot on VC 0 charged their response sizes beside 1-slot write
  // responses on VC 4, both kept full at the reset weights
  bit charge_feed = 1'b0;

  function automatic msg_t read_request_msg();
    msg_t m;
    int response_data, first_slot;
    m = build_msg(0, 0, OP_RD_REQ, 0, 1'b0, 10'(fault_random()));
    response_data = fault_range(1, 16);
    first_slot = fault_range(0, 16 - response_data);
    m.slot[0][46:42] = 5'(response_data);
    m.slot[0][55:52] = 4'(first_slot);
    return m;
  endfunction

  always @(negedge clk) begin
    if (charge_feed) begin
      while (force_q[0][0].size() < FAULT_FEED_DEPTH) force_q[0][0].push_back(read_request_msg());
      while (force_q[0][4].size() < FAULT_FEED_DEPTH)
        force_q[0][4].push_back(build_msg(0, 4, OP_WR_RSP, 0, 1'b0, 10'(fault_random())));
    end
  end

  task automatic test_fault_read_charge(int warmup, int cycles);
    int weight[];
    real limit[], expected[];
    real total, share, target, deviation;
    longint charge[2], messages[2];
    int vc[2];
    string verdict;
    vc[0] = 0;
    vc[1] = 4;
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    $display(
        "%s settings: weights at reset, instance 0 VC 0 kept full with 1-slot read requests of 1 to 16 response data slots, VC 4 with 1-slot write responses, warm-up %0d cycles, window %0d cycles, latency %0d",
        test_name, warmup, cycles, ccfg[0].latency);

    charge_feed = 1'b1;
    wait_cycles(warmup);
    open_window();
    wait_cycles(cycles);
    close_window();
    report_slots(test_name, 0, 1'b0);

    // Divide the charge that the peer took, each stream giving one message a cycle
    weight = new[2];
    limit = new[2];
    total = 0.0;
    foreach (vc[k]) begin
      charge[k] = window_charge[0][vc[k]];
      messages[k] = window_msgs[0][vc[k]];
      total += real'(charge[k]);
      weight[k] = 1;
    end
    limit[0] = real'(MAX_READ_CHARGE) * real'(window_end - window_start);
    limit[1] = real'(window_end - window_start);
    if (total == 0.0) fail("no message delivered in the window");
    fair_shares(total, weight, limit, expected);

    foreach (vc[k]) begin
      share = share_percent(real'(charge[k]), total);
      target = share_percent(expected[k], total);
      deviation = share_percent(share - target, target);
      verdict = share_within(share, target) ? "met" : "MISS";
      $display(
          "FIGURE %s VC %0d: %0d messages (%0.3f a cycle), charge %0d, %0.2f%% of the charge against a weighted share of %0.2f%%, off by %0.2f%% of its share, target within %0.0f%% of its share (%0.0f to %0.0f): %s",
          test_name, vc[k], messages[k], real'(messages[k]) / real'(window_end - window_start),
          charge[k], share, target, deviation, WEIGHT_TOLERANCE,
          expected[k] * (1.0 - WEIGHT_TOLERANCE / 100.0),
          expected[k] * (1.0 + WEIGHT_TOLERANCE / 100.0), verdict);
      if (verdict != "met")
        fail($sformatf(
             "VC %0d got %0.2f%% of the charge against a weighted share of %0.2f%%",
             vc[k],
             share,
             target
             ));
    end

    charge_feed = 1'b0;
    drain(test_name);
    final_checks(1'b1);
  endtask

  // VC 0 at a weight that its stream cannot use beside VC 1
  task automatic test_fault_fill(bit [31:0] weight_lo, int ndata, int warmup, int cycles);
    longint total;
    real capacity;
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    apb_write(0, REG_VC_WEIGHT_LO, weight_lo);
    $display(
        "%s settings: VC_WEIGHT_LO %h on instance 0, VCs 0 and 1 kept full with %0d-slot messages, warm-up %0d cycles, window %0d cycles, latency %0d",
        test_name, weight_lo, 1 + ndata, warmup, cycles, ccfg[0].latency);
    feed(8'h03, ndata, ndata, 0);
    wait_cycles(warmup);
    open_window();
    wait_cycles(cycles);
    close_window();
    report_slots(test_name, 0, 1'b0);
    total = window_slots[0][0] + window_slots[0][1];
    for (int v = 0; v < 2; v++)
      $display(
          "FIGURE %s VC %0d weight %0d: %0.2f%% of message slots (%0d of %0d)",
          test_name,
          v,
          weight_lo[8*v+:8],
          percent(
              window_slots[0][v], total
          ),
          window_slots[0][v],
          total
      );
    capacity = window_capacity();
    $display("FIGURE %s flit capacity used 0->1: %0.2f%%, target >= %0.0f%%: %s", test_name,
             capacity, CAPACITY_TARGET, (capacity >= CAPACITY_TARGET) ? "met" : "MISS");
    if (capacity < CAPACITY_TARGET)
      fail($sformatf(
           "flit capacity used %0.2f%% against %0.0f%% while VC 1 has whole messages waiting",
           capacity,
           CAPACITY_TARGET
           ));
    stop_feed();
    drain(test_name);
    final_checks(1'b1);
  endtask

  // One malformed message on a VC, then a good 5-slot one
  task automatic test_malformed(int which);
    msg_t bad, good;
    int vc, pending_syncs;
    int protocol[NUM_INST];
    string partial_note = "";
    string strobe_note = "";
    bit [1:0] op;
    longint deadline;
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    wait_cycles(500);
    for (int i = 0; i < NUM_INST; i++) apb_write(i, FAULT_REG_CNT_PROTOCOL, 32'h0);

    // Send a message that the channel turns malformed in flight
    case (which)
      1: begin
        vc = 5;
        bad = build_msg(0, vc, OP_RD_RSP, 2, 1'b0, 10'h2A5);
        ccfg[0].malform_data = 5'd6;
        ccfg[0].malform_partial = 1'b0;
        ccfg[0].malform_strobe_at = 0;
      end
      2: begin
        vc = 1;
        bad = build_msg(0, vc, OP_WR_REQ, 5, 1'b1, 10'h2A5);
        ccfg[0].malform_data = 5'd4;
        ccfg[0].malform_partial = 1'b1;
        ccfg[0].malform_strobe_at = 2;
      end
      3: begin
        vc = 1;
        bad = build_msg(0, vc, OP_WR_REQ, 4, 1'b0, 10'h2A5);
        ccfg[0].malform_data = 5'd3;
        ccfg[0].malform_partial = 1'b0;
        ccfg[0].malform_strobe_at = 1;
      end
      default: begin
        vc = 1;
        bad = build_msg(0, vc, OP_WR_REQ, 11, 1'b0, 10'h2A5);
        ccfg[0].malform_data = 5'd10;
        ccfg[0].malform_partial = 1'b1;
        ccfg[0].malform_strobe_at = 1;
      end
    endcase
    op = (vc < 4) ? OP_WR_REQ : OP_RD_RSP;
    good = build_msg(0, vc, op, 4, 1'b0, 10'h15A);
    bad.withheld = 1'b1;
    ccfg[0].malform_vc = 3'(vc);
    ccfg[0].malform_tag = 10'h2A5;
    ccfg[0].malform_armed = 1'b1;
    if (ccfg[0].malform_partial) partial_note = " and the partial bit";
    if (ccfg[0].malform_strobe_at > 0)
      strobe_note = $sformatf(", its slot %0d marked strobe", ccfg[0].malform_strobe_at);
    $display(
        "[cycle %0d] %s: VC %0d, a %0d-slot message sent with header %h, received with %0d data slots%s%s, then a good 5-slot message",
        cycle, test_name, vc, bad.nslots, bad.slot[0], ccfg[0].malform_data, partial_note,
        strobe_note);
    force_q[0][vc].push_back(bad);
    force_q[0][vc].push_back(good);

    // Wait for the good message
    deadline = cycle + 5000;
    while ((accepted[0][vc] < 2 || exp_q[0][vc].size() > 0) && cycle < deadline) @(posedge clk);
    wait_cycles(200);
    if (cstat[0].malformed != 1 || ccfg[0].malform_armed)
      fail("the channel did not find the message to make malformed");
    if (delivered[0][vc] != 1 || exp_q[0][vc].size() != 0 || withheld[0][vc] != 1)
      fail($sformatf(
           "VC %0d: %0d good messages delivered, %0d waiting, expected the good message alone",
           vc,
           delivered[0][vc],
           exp_q[0][vc].size()
           ));
    protocol[0] = 0;
    protocol[1] = 1;
    check_counters(protocol);

    // The next sync must report every slot sent as freed
    pending_syncs = cstat[1].syncs_seen;
    deadline = cycle + 8000;
    while (cstat[1].syncs_seen == pending_syncs && cycle < deadline) @(posedge clk);
    if (cstat[1].syncs_seen == pending_syncs) fail("no sync flit from instance 1");
    for (int p = 0; p < 16; p++) begin
      $display("FIGURE %s pair %0d (VC %0d %s): %0d slots sent, %0d freed at the next sync",
               test_name, p, p / 2, (p % 2) ? "shared" : "reserved", credit_sent[0][p],
               sync_freed[1][p]);
      if (sync_freed[1][p] != credit_sent[0][p])
        fail($sformatf(
             "VC %0d %s pool: sync reports %0d slots freed of %0d sent, so the sender's view stays %0d short",
             p / 2,
             (p % 2) ? "shared" : "reserved",
             sync_freed[1][p],
             credit_sent[0][p],
             13'(credit_sent[0][p] - sync_freed[1][p])
             ));
    end
    check_drained();
  endtask

  // A peer that ignores credit overruns the receive buffer on two held VCs
  task automatic test_overrun();
    int count[2] = '{411, 88};
    int sent_slots, min_dropped, pool_overflows, dropped, arrived;
    bit [31:0] protocol;
    longint deadline;
    set_sinks(100);
    set_gaps(0);
    kcfg[1][6].hold = 1'b1;
    kcfg[1][7].hold = 1'b1;

    // Let instance 0 see big reserved pools on VCs 6 and 7, and swap them for the shared pool
    for (int v = 0; v < NUM_VC; v++) ccfg[1].init_reserved[v] = 13'(RES_SLOTS);
    ccfg[1].init_reserved[6] = 13'd8191;
    ccfg[1].init_reserved[7] = 13'd8191;
    ccfg[1].init_shared = 13'(FAULT_SHARED_SLOTS);
    ccfg[1].resize_init = 1'b1;
    ccfg[0].swap_pool_vcs = 8'hC0;
    ccfg[1].swap_pool_vcs = 8'hC0;
    reset_both(20);
    bring_up();
    credit_check_after = 64'h7FFF_FFFF_FFFF_FFFF;

    sent_slots = 0;
    for (int k = 0; k < 2; k++) begin
      for (int n = 0; n < count[k]; n++)
      force_q[0][6+k].push_back(build_msg(0, 6 + k, OP_RD_RSP, 16, 1'b0, 10'(n)));
      sent_slots += 17 * count[k];
    end
    // Count the two held streams' 40 slots each beside the buffer's rows. Of 8,483 slots at
    // most 8,192 + 2 x 40 = 8,272 stay, so the other 211 drop at least 13 messages of 17 slots.
    min_dropped = (sent_slots - FAULT_BUFFER_SLOTS - 2 * FAULT_STREAM_SLOTS + 16) / 17;
    pool_overflows = count[0] + count[1] - FAULT_SHARED_SLOTS / 17;
    $display(
        "[cycle %0d] %s: %0d and %0d messages of 17 slots on VCs 6 and 7, received as shared, %0d slots against a buffer of %0d and two held streams of %0d",
        cycle, test_name, count[0], count[1], sent_slots, FAULT_BUFFER_SLOTS, FAULT_STREAM_SLOTS);

    // Wait until every message has crossed the channel
    deadline = cycle + 30000;
    while ((int'(credit_sent[0][12]) != (17 * count[0]) % FAULT_COUNTER_WRAP ||
            int'(credit_sent[0][14]) != (17 * count[1]) % FAULT_COUNTER_WRAP) && cycle < deadline)
      @(posedge clk);
    if (cycle >= deadline)
      fail($sformatf(
           "instance 0 sent only %0d and %0d slots on VCs 6 and 7",
           credit_sent[0][12],
           credit_sent[0][14]
           ));
    wait_cycles(2 * ccfg[0].latency + 500);
    $display("[cycle %0d] every message sent, instance 1 holds %0d slots on VC 6 and %0d on VC 7",
             cycle, mon[1].vc_occ[6], mon[1].vc_occ[7]);

    // Let the receiver drop any message, whole, then release the streams
    void'(mark_may_lose(0, cycle));
    kcfg[1][6].hold = 1'b0;
    kcfg[1][7].hold = 1'b0;
    deadline = cycle + 20000;
    while ((mon[1].vc_occ[6] != 0 || mon[1].vc_occ[7] != 0) && cycle < deadline) @(posedge clk);
    wait_cycles(500);
    if (mon[1].vc_occ[6] != 0 || mon[1].vc_occ[7] != 0)
      fail($sformatf(
           "instance 1 still holds %0d and %0d slots on VCs 6 and 7 after the release",
           mon[1].vc_occ[6],
           mon[1].vc_occ[7]
           ));
    check_drained();

    dropped = lost_in_reset[0][6] + lost_in_reset[0][7];
    arrived = delivered[0][6] + delivered[0][7];
    apb_read(1, FAULT_REG_CNT_PROTOCOL, protocol);
    $display(
        "FIGURE %s: %0d messages delivered intact, %0d dropped whole (at least %0d cannot fit), CNT_PROTOCOL %0d, %0d messages past the shared pool",
        test_name, arrived, dropped, min_dropped, protocol, pool_overflows);
    if (arrived + dropped != count[0] + count[1])
      fail($sformatf(
           "%0d delivered and %0d dropped of %0d sent", arrived, dropped, count[0] + count[1]));
    if (dropped < min_dropped || dropped > pool_overflows)
      fail($sformatf(
           "%0d messages dropped, expected %0d to %0d", dropped, min_dropped, pool_overflows));
    // Count cycles, not messages: one beat touches at most two 17-slot messages,
    // and a message past the pool spans at most three beats and one drop
    if (int'(protocol) < (dropped + 1) / 2 || int'(protocol) > 4 * pool_overflows)
      fail($sformatf(
           "CNT_PROTOCOL %0d, expected from %0d (the %0d dropped) to %0d (%0d past the shared pool)",
           protocol,
           (dropped + 1) / 2,
           dropped,
           4 * pool_overflows,
           pool_overflows
           ));
  endtask

  // Software restarts the link under paced traffic with every sink ready
  task automatic test_restart_flush(int rounds);
    int victim, survivor, interval;
    longint init_before, deadline;
    bit victim_marked, survivor_marked;
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();

    // Keep the quiet period above the round trip of 2L + 10 cycles, so a session carries traffic
    write_both(FAULT_REG_INIT_QUIET, 32'd128);
    feed('1, 8, 16, 375);
    wait_cycles(2000);

    for (int round = 0; round < rounds; round++) begin
      interval = fault_range(800, 1600);
      victim   = fault_range(0, 1);
      survivor = 1 - victim;
      apb_write(survivor, REG_IRQ_STATUS, 32'h1FF);
      apb_write(survivor, REG_IRQ_ENABLE, 32'h1 << IRQ_PEER_RESET);
      init_before = flit_cover[victim].flit_type[4];
      apb_write(victim, FAULT_REG_LINK_CTRL, 32'h1);
      $display("[cycle %0d] round %0d: instance %0d restarted, next restart in %0d cycles", cycle,
               round, victim, interval);

      // Let each side lose what it took before its flush
      victim_marked = 1'b0;
      survivor_marked = 1'b0;
      deadline = cycle + longint'(interval);
      while (cycle < deadline) begin
        @(negedge clk);
        if (!victim_marked && flit_cover[victim].flit_type[4] != init_before) begin
          void'(mark_may_lose(victim, cycle));
          victim_marked = 1'b1;
        end
        if (!survivor_marked && irq[survivor] === 1'b1) begin
          void'(mark_may_lose(survivor, cycle));
          survivor_marked = 1'b1;
        end
      end
      if (!victim_marked || !survivor_marked)
        fail($sformatf(
             "round %0d: instance %0d sent no init flit or instance %0d saw no peer reset",
             round,
             victim,
             survivor
             ));
      apb_write(survivor, REG_IRQ_STATUS, 32'h1FF);
      apb_write(survivor, REG_IRQ_ENABLE, 32'h1FF);
    end

    stop_feed();
    wait_up(4 * (ccfg[0].latency + ccfg[1].latency) + 6000);
    drain(test_name);
    final_checks(1'b0);
  endtask

  // Lower a VC's cap far below what it holds at the peer
  task automatic test_cap_lowered();
    int held_before, step, last_shared, granted_after;
    bit [12:0] reserved_sent, shared_sent, returned;
    longint deadline;
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();

    // Fill the peer with 60 messages of 17 slots on VC 2
    kcfg[1][2].hold = 1'b1;
    for (int n = 0; n < 60; n++)
      force_q[0][2].push_back(build_msg(0, 2, OP_WR_REQ, 16, 1'b0, 10'(n)));
    deadline = cycle + 20000;
    while (int'(credit_sent[0][4]) + int'(credit_sent[0][5]) != 60 * 17 && cycle < deadline)
      @(posedge clk);
    wait_cycles(2 * ccfg[0].latency + 200);
    reserved_sent = credit_sent[0][4];
    shared_sent   = credit_sent[0][5];
    $display(
        "[cycle %0d] %s: VC 2 sent %0d reserved and %0d shared slots, instance 1 holds %0d on VC 2",
        cycle, test_name, reserved_sent, shared_sent, mon[1].vc_occ[2]);
    if (int'(reserved_sent) + int'(shared_sent) != 60 * 17)
      fail("VC 2 did not send its 60 messages");

    // Lower the cap, then offer more messages
    apb_write(0, REG_VC_CAP + 12'(4 * 2), 32'd100);
    wait_cycles(16);
    for (int n = 0; n < 20; n++)
      force_q[0][2].push_back(build_msg(0, 2, OP_WR_REQ, 16, 1'b0, 10'(100 + n)));
    wait_cycles(3000);
    if (credit_sent[0][4] != reserved_sent || credit_sent[0][5] != shared_sent)
      fail($sformatf(
           "VC 2 sent %0d reserved and %0d shared slots more with its cap at 100 and its peer full",
           13'(credit_sent[0][4] - reserved_sent),
           13'(credit_sent[0][5] - shared_sent)
           ));

    // Release the peer and check every shared grant against the cap
    kcfg[1][2].hold = 1'b0;
    last_shared = int'(credit_sent[0][5]);
    granted_after = 0;
    deadline = cycle + 20000;
    while ((accepted[0][2] < 80 || exp_q[0][2].size() > 0) && cycle < deadline) begin
      @(negedge clk);
      if (int'(credit_sent[0][5]) != last_shared) begin
        returned = 13'(mon[0].returned[2][1]);
        held_before = int'(13'(13'(last_shared) - returned));
        step = int'(13'(credit_sent[0][5] - 13'(last_shared)));
        granted_after += step;
        if (held_before + step > 100)
          fail(
              $sformatf(
              "VC 2 granted %0d shared slots while it held %0d of its cap of 100", step, held_before
              ));
        last_shared = int'(credit_sent[0][5]);
      end
    end
    $display("FIGURE %s: %0d shared slots granted on VC 2 after the release", test_name,
             granted_after);
    drain(test_name);
    final_checks(1'b1);
  endtask
