// Isolation and weighted sharing tests

  localparam bit [11:0] ISO_REG_PORT_WEIGHT = 12'h028;
  localparam bit [11:0] ISO_REG_VC_CAP = 12'h040;
  localparam bit [11:0] ISO_REG_CLASS_LIMIT = 12'h060;
  localparam bit [11:0] ISO_REG_CNT_PROTOCOL = 12'h114;
  localparam int ISO_SHARED_SLOTS = 7552;
  localparam int ISO_RESERVED_SLOTS = 64;
  localparam int ISO_MESSAGE_SLOTS = 17;
  localparam int ISO_BEAT_BYTES = 64;
  localparam int ISO_ENDLESS = 1 << 24;
  localparam real ISO_SHARE_TARGET = 95.0;
  localparam real ISO_WEIGHT_TOLERANCE = 3.0;
  localparam real ISO_AGREEMENT_POINTS = 1.0;
  localparam int ISO_STREAM_BASE = 200;

  // Bytes each requester moves, counted on the W and R handshakes
  longint iso_write_bytes[NUM_MASTER];
  longint iso_read_bytes[NUM_MASTER];

  // Slots each receive buffer freed per VC in the last window
  longint iso_vc_slots[NUM_INST][8];

  // Caps and limits as programmed, the same on both instances
  int iso_cap[8];
  int iso_limit[4];
  int iso_misses = 0;
  real iso_agreement = 0.0;

  for (genvar i = 0; i < NUM_INST; i++) begin : g_iso_bytes
    always @(posedge clk) begin
      for (int p = 0; p < NUM_PORT; p++) begin
        if (g_inst[i].s_axi_wvalid[p] === 1'b1 && g_inst[i].s_axi_wready[p] === 1'b1)
          iso_write_bytes[i*NUM_PORT+p] += ISO_BEAT_BYTES;
        if (g_inst[i].s_axi_rvalid[p] === 1'b1 && g_inst[i].s_axi_rready[p] === 1'b1)
          iso_read_bytes[i*NUM_PORT+p] += ISO_BEAT_BYTES;
      end
    end
  end

  // Slot monitor counters of an instance's receive buffer
  function automatic longint iso_peak_vc(int inst, int vc);
    if (inst == 0) return longint'(g_inst[0].u_ep.u_link.u_slot_mon.peak_vc[vc]);
    return longint'(g_inst[1].u_ep.u_link.u_slot_mon.peak_vc[vc]);
  endfunction

  function automatic longint iso_vc_occ(int inst, int vc);
    if (inst == 0) return longint'(g_inst[0].u_ep.u_link.u_slot_mon.vc_occ[vc]);
    return longint'(g_inst[1].u_ep.u_link.u_slot_mon.vc_occ[vc]);
  endfunction

  function automatic longint iso_peak_shared(int inst);
    if (inst == 0) return longint'(g_inst[0].u_ep.u_link.u_slot_mon.peak_shared);
    return longint'(g_inst[1].u_ep.u_link.u_slot_mon.peak_shared);
  endfunction

  function automatic void iso_align(int m, bit on);
    case (m)
      0: g_inst[0].g_port[0].u_master.align_bursts = on;
      1: g_inst[0].g_port[1].u_master.align_bursts = on;
      2: g_inst[0].g_port[2].u_master.align_bursts = on;
      3: g_inst[0].g_port[3].u_master.align_bursts = on;
      4: g_inst[1].g_port[0].u_master.align_bursts = on;
      5: g_inst[1].g_port[1].u_master.align_bursts = on;
      6: g_inst[1].g_port[2].u_master.align_bursts = on;
      default: g_inst[1].g_port[3].u_master.align_bursts = on;
    endcase
  endfunction

  // Restart the request streams of every requester from this seed's own streams
  function automatic void iso_restart_streams();
    g_inst[0].g_port[0].u_master.steady_stream = 1'b1;
    g_inst[0].g_port[1].u_master.steady_stream = 1'b1;
    g_inst[0].g_port[2].u_master.steady_stream = 1'b1;
    g_inst[0].g_port[3].u_master.steady_stream = 1'b1;
    g_inst[1].g_port[0].u_master.steady_stream = 1'b1;
    g_inst[1].g_port[1].u_master.steady_stream = 1'b1;
    g_inst[1].g_port[2].u_master.steady_stream = 1'b1;
    g_inst[1].g_port[3].u_master.steady_stream = 1'b1;
    g_inst[0].g_port[0].u_master.restart_stream(ISO_STREAM_BASE + 0);
    g_inst[0].g_port[1].u_master.restart_stream(ISO_STREAM_BASE + 1);
    g_inst[0].g_port[2].u_master.restart_stream(ISO_STREAM_BASE + 2);
    g_inst[0].g_port[3].u_master.restart_stream(ISO_STREAM_BASE + 3);
    g_inst[1].g_port[0].u_master.restart_stream(ISO_STREAM_BASE + 4);
    g_inst[1].g_port[1].u_master.restart_stream(ISO_STREAM_BASE + 5);
    g_inst[1].g_port[2].u_master.restart_stream(ISO_STREAM_BASE + 6);
    g_inst[1].g_port[3].u_master.restart_stream(ISO_STREAM_BASE + 7);
    $display("[cycle %0d] every requester restarts its request stream from the same seed", cycle);
  endfunction

  function automatic void iso_hold(int inst, bit [3:0] classes);
    if (inst == 0) g_inst[0].u_hbm.hold_class = classes;
    else g_inst[1].u_hbm.hold_class = classes;
    $display("[cycle %0d] HBM %0d holds the responses of classes %b", cycle, inst, classes);
  endfunction

  function automatic longint iso_freed(int inst, int vc);
    if (inst == 0) return g_inst[0].freed_now[vc][0] + g_inst[0].freed_now[vc][1];
    return g_inst[1].freed_now[vc][0] + g_inst[1].freed_now[vc][1];
  endfunction

  function automatic longint iso_moved(int m, bit writes, bit reads);
    return (writes ? iso_write_bytes[m] : 0) + (reads ? iso_read_bytes[m] : 0);
  endfunction

  // Cycles in which a requester offered a data beat or read address that was not taken
  function automatic longint iso_held_back(int m, bit writes);
    return writes ? mstat[m].w_stall : mstat[m].ar_stall;
  endfunction

  function automatic int iso_done(int m);
    return rd_done[m] + wr_done[m];
  endfunction

  // Program caps, class limits and port weights on both instances
  task automatic iso_program(int cap[8], int limit[4], bit [31:0] port_weight);
    string text;
    for (int v = 0; v < 8; v++) begin
      iso_cap[v] = cap[v];
      write_both(ISO_REG_VC_CAP + 12'(4 * v), 32'(cap[v]));
    end
    for (int c = 0; c < 4; c++) begin
      iso_limit[c] = limit[c];
      write_both(ISO_REG_CLASS_LIMIT + 12'(4 * c), 32'(limit[c]));
    end
    write_both(ISO_REG_PORT_WEIGHT, port_weight);
    text = "";
    for (int v = 0; v < 8; v++) text = {text, $sformatf(" %0d", cap[v])};
    $display("%s settings on both instances: VC_CAP%s, CLASS_LIMIT %0d %0d %0d %0d", test_name,
             text, limit[0], limit[1], limit[2], limit[3]);
    $display("%s settings on both instances: PORT_WEIGHT %h, VC weights 1 (reset value)",
             test_name, port_weight);
  endtask

  // Set one requester: full-width beats, no FIXED bursts, responses taken at once
  function automatic void iso_requester(int m, int write_pct, int bytes, int class_value);
    mcfg[m] = default_master_cfg();
    mcfg[m].mode = MODE_RANDOM;
    mcfg[m].write_pct = write_pct;
    mcfg[m].narrow_pct = 0;
    mcfg[m].fixed_pct = 0;

    // Keep every ID on one class. A class change holds the port for a round trip,
    // which moves a port's bytes by over 20% between two windows.
    mcfg[m].qos_change_pct = 0;
    mcfg[m].force_class = class_value;
    mcfg[m].bready_pct = 100;
    mcfg[m].rready_pct = 100;
    if (bytes > 0) begin
      mcfg[m].min_bytes = bytes;
      mcfg[m].max_bytes = bytes;
      mcfg[m].wrap_pct = 0;
      mcfg[m].partial_pct = 0;
    end
    iso_align(m, bytes > 0);
  endfunction

  task automatic iso_start(bit [NUM_MASTER-1:0] active);
    @(negedge clk);
    for (int m = 0; m < NUM_MASTER; m++)
      if (active[m]) begin
        mcfg[m].target = ISO_ENDLESS;
        mcfg[m].go = 1'b1;
      end
    $display("[cycle %0d] requesters %b start", cycle, active);
  endtask

  // Stop new requests and wait for every response
  task automatic iso_drain(string label);
    bit busy;
    @(negedge clk);
    for (int m = 0; m < NUM_MASTER; m++)
      if (mcfg[m].target > mstat[m].generated) mcfg[m].target = mstat[m].generated;
    $display("[cycle %0d] %s: requests stopped, draining", cycle, label);
    busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = total_outstanding() > 0;
      for (int m = 0; m < NUM_MASTER; m++) if (mstat[m].queued > 0) busy = 1'b1;
    end
    for (int m = 0; m < NUM_MASTER; m++) mcfg[m].go = 1'b0;
    $display("[cycle %0d] %s: every response received", cycle, label);
  endtask

  // Count the bytes each requester moves over a window
  task automatic iso_window(string label, int cycles, bit writes, bit reads,
                            output longint bytes[NUM_MASTER]);
    longint start[NUM_MASTER];
    open_window();
    for (int m = 0; m < NUM_MASTER; m++) start[m] = iso_moved(m, writes, reads);
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < 8; v++) iso_vc_slots[i][v] = iso_freed(i, v);
    $display("[cycle %0d] %s: measuring for %0d cycles", cycle, label, cycles);
    wait_cycles(cycles);
    for (int m = 0; m < NUM_MASTER; m++) bytes[m] = iso_moved(m, writes, reads) - start[m];
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < 8; v++) iso_vc_slots[i][v] = iso_freed(i, v) - iso_vc_slots[i][v];
    close_window();
    $display("[cycle %0d] %s: window closed", cycle, label);
    report_link(0, label, 1'b0);
    report_link(1, label, 1'b0);
  endtask

  function automatic void iso_share_line(string label, string what, longint amount, longint fair,
                                        string unit);
    real   percent;
    string verdict;
    percent = (fair > 0) ? 100.0 * real'(amount) / real'(fair) : 0.0;
    if (fair == 0) verdict = "MISS (nothing moved in the fair-share run)";
    else if (percent >= ISO_SHARE_TARGET) verdict = "met";
    else verdict = "MISS";
    if (verdict != "met") iso_misses++;
    $display("FIGURE %s share of %s: %0d %s against a fair share of %0d %s, %0.2f%%, target >= %0.0f%%: %s",
             label, what, amount, unit, fair, unit, percent, ISO_SHARE_TARGET, verdict);
  endfunction

  function automatic void iso_share(string label, int m, longint bytes, longint fair);
    iso_share_line(label, $sformatf("instance %0d port %0d", m / NUM_PORT, m % NUM_PORT), bytes,
                   fair, "B");
  endfunction

  // Compare the slots a receive buffer freed on one VC with the fair-share run
  function automatic void iso_vc_share(string label, int inst, int vc,
                                       longint fair[NUM_INST][8]);
    iso_share_line(label, $sformatf("VC %0d into instance %0d", vc, inst), iso_vc_slots[inst][vc],
                   fair[inst][vc], "slots");
  endfunction

  // Read an instance's protocol error counter, which also clears it
  task automatic iso_protocol_zero(int inst, string when);
    bit [31:0] value;
    apb_read(inst, ISO_REG_CNT_PROTOCOL, value);
    $display("[cycle %0d] instance %0d CNT_PROTOCOL %0d %s", cycle, inst, value, when);
    if (value != 0)
      fail($sformatf(
           "instance %0d: CNT_PROTOCOL %0d %s, a pool or cap overflowed", inst, value, when));
  endtask

  // Compare every VC's peak and the shared pool's peak with their limits
  function automatic void iso_pool_checks();
    longint peak;
    for (int i = 0; i < NUM_INST; i++) begin
      for (int v = 0; v < 8; v++) begin
        peak = iso_peak_vc(i, v);
        if (peak > longint'(iso_cap[v] + ISO_RESERVED_SLOTS))
          fail($sformatf(
               "instance %0d VC %0d held %0d slots, over its cap of %0d plus %0d reserved",
               i,
               v,
               peak,
               iso_cap[v],
               ISO_RESERVED_SLOTS
               ));
      end
      peak = iso_peak_shared(i);
      $display(
          "FIGURE %s instance %0d receive buffer peaks: shared %0d of %0d, VCs %0d %0d %0d %0d %0d %0d %0d %0d",
          test_name, i, peak, ISO_SHARED_SLOTS, iso_peak_vc(i, 0), iso_peak_vc(i, 1), iso_peak_vc(
          i, 2), iso_peak_vc(i, 3), iso_peak_vc(i, 4), iso_peak_vc(i, 5), iso_peak_vc(i, 6),
          iso_peak_vc(i, 7));
      if (peak > longint'(ISO_SHARED_SLOTS))
        fail($sformatf(
             "instance %0d shared pool held %0d slots, over its %0d", i, peak, ISO_SHARED_SLOTS));
    end
  endfunction

  // Wait until a VC of instance 1 holds at least the given slots
  task automatic iso_wait_occupancy(int vc, longint slots, int limit, string what);
    longint deadline;
    deadline = cycle + longint'(limit);
    while (iso_vc_occ(1, vc) < slots && cycle < deadline) wait_cycles(16);
    $display("[cycle %0d] instance 1 holds %0d %0d %0d %0d slots on VCs 0 to 3, shared peak %0d",
             cycle, iso_vc_occ(1, 0), iso_vc_occ(1, 1), iso_vc_occ(1, 2), iso_vc_occ(1, 3),
             iso_peak_shared(1));
    if (iso_vc_occ(1, vc) < slots)
      fail($sformatf(
           "VC %0d of instance 1 holds %0d slots after %0d cycles, under the %0d of %s",
           vc,
           iso_vc_occ(
               1, vc
           ),
           limit,
           slots,
           what
           ));
    else $display("[cycle %0d] %s", cycle, what);
  endtask

  function automatic int iso_warmup();
    return 2 * (ccfg[0].latency + ccfg[1].latency) + 2000;
  endfunction

  // Compare one share in two fair-share runs and return their difference in points
  function automatic real iso_agree_line(string label, string what, longint first, longint second,
                                         string unit);
    real points;
    points = (first + second > 0) ?
        200.0 * real'((first > second) ? first - second : second - first) / real'(first + second) :
        100.0;
    $display("FIGURE %s fair-share runs of %s: %0d and %0d %s, %0.2f points apart",
             label, what, first, second, unit, points);
    return points;
  endfunction

  // Measure the fair shares twice from the same requester streams and keep their mean
  task automatic iso_fair_runs(string label, bit [NUM_MASTER-1:0] active, int window,
                               bit [NUM_MASTER-1:0] ports, bit [NUM_INST*8-1:0] vcs,
                               output longint fair[NUM_MASTER], output longint fair_vc[NUM_INST][8]);
    longint bytes[2][NUM_MASTER];
    longint slots[2][NUM_INST][8];
    real points, worst;
    for (int run = 0; run < 2; run++) begin
      iso_restart_streams();
      iso_start(active);
      wait_cycles(iso_warmup());
      iso_window($sformatf("%s, run %0d", label, run + 1), window, 1'b1, 1'b1, bytes[run]);
      slots[run] = iso_vc_slots;
      iso_drain($sformatf("fair-share run %0d", run + 1));
    end

    // Check that the window is long enough for the two runs to agree
    worst = 0.0;
    for (int m = 0; m < NUM_MASTER; m++) begin
      fair[m] = (bytes[0][m] + bytes[1][m]) / 2;
      if (!ports[m]) continue;
      points = iso_agree_line(test_name, $sformatf("instance %0d port %0d", m / NUM_PORT,
                              m % NUM_PORT), bytes[0][m], bytes[1][m], "B");
      if (points > worst) worst = points;
    end
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < 8; v++) begin
      fair_vc[i][v] = (slots[0][i][v] + slots[1][i][v]) / 2;
      if (!vcs[8*i+v]) continue;
      points = iso_agree_line(test_name, $sformatf("VC %0d into instance %0d", v, i),
                              slots[0][i][v], slots[1][i][v], "slots");
      if (points > worst) worst = points;
    end
    $display("FIGURE %s: the two fair-share runs of %0d cycles agree within %0.2f points, required within %0.1f: %s",
             test_name, window, worst, ISO_AGREEMENT_POINTS,
             (worst <= ISO_AGREEMENT_POINTS) ? "met" : "MISS");
    iso_agreement = worst;
  endtask

  // Use case 3: one port holds RREADY low under saturated random traffic
  task automatic test_iso_rready(int window);
    localparam int STALLED = 0;
    longint fair[NUM_MASTER], seen[NUM_MASTER];
    longint fair_vc[NUM_INST][8];
    longint stall_before, stall_after, last;
    int reads_held;
    reset_both(20);
    bring_up();
    iso_program('{default: ISO_SHARED_SLOTS}, '{default: 256}, 32'h0101_0101);
    $display(
        "%s: instance 0 port 0 holds RREADY low; the other seven ports run random 64 to 256 B reads and writes",
        test_name);
    $display(
        "%s: a port's fair share is the bytes it moves (W and R beats) from the same request streams with port 0 idle, the mean of two runs",
        test_name);
    for (int m = 0; m < NUM_MASTER; m++) iso_requester(m, 50, 0, -1);

    // Measure the fair shares twice with the stalled port idle
    iso_fair_runs("fair share, port 0 idle", ~NUM_MASTER'(1 << STALLED), window,
                  ~NUM_MASTER'(1 << STALLED), '1, fair, fair_vc);

    // Hold RREADY low until the port runs out of read tags
    mcfg[STALLED].rready_pct = 0;
    iso_restart_streams();
    iso_start('1);
    last = mstat[STALLED].ar_stall;
    for (int k = 0; k < 200; k++) begin
      wait_cycles(100);
      if (mstat[STALLED].ar_stall - last >= 100) break;
      last = mstat[STALLED].ar_stall;
    end
    reads_held = 0;
    for (int k = STALLED * NUM_ID; k < (STALLED + 1) * NUM_ID; k++) reads_held += rd_pend[k].size();
    $display("[cycle %0d] port 0 has %0d read bursts outstanding and ARREADY held low", cycle,
             reads_held);
    wait_cycles(iso_warmup());
    stall_before = mstat[STALLED].ar_stall;
    iso_window("port 0 with RREADY low", window, 1'b1, 1'b1, seen);
    stall_after = mstat[STALLED].ar_stall;
    $display("FIGURE %s: port 0 ARREADY low with ARVALID high for %0d of %0d measured cycles",
             test_name, stall_after - stall_before, window);
    if (stall_after - stall_before < longint'(window / 2))
      fail($sformatf(
           "port 0 had ARREADY low for only %0d of %0d cycles: the stalled port never ran out of tags",
           stall_after - stall_before,
           window
           ));

    // Release RREADY and check every response
    mcfg[STALLED].rready_pct = 100;
    $display("[cycle %0d] port 0 releases RREADY", cycle);
    iso_drain("stalled run");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();
    for (int m = 0; m < NUM_MASTER; m++)
      if (m != STALLED) iso_share(test_name, m, seen[m], fair[m]);
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < 8; v++) iso_vc_share(test_name, i, v, fair_vc);
    $display("FIGURE %s: %0d of 23 shares (7 ports, 16 VCs) below target", test_name, iso_misses);
  endtask

  // Use case 3: the HBM of instance 1 holds every response of class 0
  task automatic test_iso_hbm_stall(int window);
    localparam int CAP = 2048;
    localparam int LIMIT = 64;
    longint fair[NUM_MASTER], seen[NUM_MASTER];
    longint fair_vc[NUM_INST][8];
    reset_both(20);
    bring_up();
    iso_program('{default: CAP}, '{default: LIMIT}, 32'h0101_0101);
    $display(
        "%s: instance 0 port p sends class p; port 0 streams 256 B writes, ports 1 to 3 random 64 to 256 B reads and writes",
        test_name);
    $display(
        "%s: a VC pair's fair share is the bytes its port moves (W and R beats) from the same request streams with port 0 idle, the mean of two runs",
        test_name);
    iso_requester(0, 100, 256, 0);
    for (int p = 1; p < NUM_PORT; p++) iso_requester(p, 50, 0, p);

    // Measure the fair shares twice with class 0 idle
    iso_fair_runs("fair share, class 0 idle", NUM_MASTER'(4'b1110), window, NUM_MASTER'(4'b1110),
                  {8'b0000_1110, 8'b1110_0000}, fair, fair_vc);

    // Stall class 0 at HBM 1 until VC 0 fills to its cap
    iso_hold(1, 4'b0001);
    iso_restart_streams();
    iso_start(NUM_MASTER'(4'b1111));
    iso_wait_occupancy(0, CAP, 5 * iso_warmup(), "VC 0 at its cap");
    wait_cycles(iso_warmup());
    iso_window("class 0 stalled at HBM 1", window, 1'b1, 1'b1, seen);
    $display("FIGURE %s: VC 0 of instance 1 holds %0d slots, peak %0d, cap %0d plus %0d reserved",
             test_name, iso_vc_occ(1, 0), iso_peak_vc(1, 0), CAP, ISO_RESERVED_SLOTS);
    iso_protocol_zero(1, "with VC 0 at its cap");

    // Release the class and check every response
    iso_hold(1, 4'b0000);
    iso_drain("stalled run");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();
    for (int p = 1; p < NUM_PORT; p++) iso_share(test_name, p, seen[p], fair[p]);
    for (int v = 1; v < 4; v++) begin
      iso_vc_share(test_name, 1, v, fair_vc);
      iso_vc_share(test_name, 0, v + 4, fair_vc);
    end
    $display("FIGURE %s: %0d of 9 shares (3 ports, 6 VCs) below target", test_name, iso_misses);
  endtask

  // Use case 4: four saturated ports of one class, weights 1:1:2:4 at the requester
  task automatic test_iso_weights(bit writes, int window, bit [31:0] responder_weight);
    int weight[NUM_PORT] = '{1, 1, 2, 4};
    longint bytes[NUM_MASTER];
    longint held[NUM_PORT];
    longint total;
    real share, target, deviation;
    string verdict;
    reset_both(20);
    bring_up();
    iso_program('{default: ISO_SHARED_SLOTS}, '{default: 256}, 32'h0402_0101);
    if (responder_weight != 32'h0402_0101) begin
      apb_write(1, ISO_REG_PORT_WEIGHT, responder_weight);
      $display("%s settings: PORT_WEIGHT %h on instance 1, the responder", test_name,
               responder_weight);
    end
    $display("%s: instance 0 ports 0 to 3 send saturated 256 B aligned %s on class 0", test_name,
             writes ? "full writes" : "reads");
    $display("%s: a port's share is its %s bytes over all four ports' in %0d cycles", test_name,
             writes ? "W" : "R", window);
    for (int p = 0; p < NUM_PORT; p++) iso_requester(p, writes ? 100 : 0, 256, 0);
    iso_start(NUM_MASTER'(4'b1111));
    wait_cycles(iso_warmup());
    for (int p = 0; p < NUM_PORT; p++) held[p] = iso_held_back(p, writes);
    iso_window("weights 1:1:2:4", window, writes, !writes, bytes);
    for (int p = 0; p < NUM_PORT; p++)
      $display("FIGURE %s port %0d: %s held back by the port in %0d of %0d measured cycles",
               test_name, p, writes ? "W" : "AR", iso_held_back(p, writes) - held[p], window);
    iso_drain("weighted run");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();

    total = 0;
    for (int p = 0; p < NUM_PORT; p++) total += bytes[p];
    if (total == 0) fail("no bytes moved in the measured window");
    for (int p = 0; p < NUM_PORT; p++) begin
      share = (total > 0) ? 100.0 * real'(bytes[p]) / real'(total) : 0.0;
      target = 100.0 * real'(weight[p]) / 8.0;
      deviation = 100.0 * (share - target) / target;
      verdict = (deviation <= ISO_WEIGHT_TOLERANCE && deviation >= -ISO_WEIGHT_TOLERANCE) ?
          "met" : "MISS";
      if (verdict != "met") iso_misses++;
      $display(
          "FIGURE %s port %0d weight %0d: %0d B, %0.2f%% of the bytes against %0.2f%%, off by %0.2f points (%0.2f%% of its share), target within %0.0f%% of its share: %s",
          test_name, p, weight[p], bytes[p], share, target, share - target, deviation,
          ISO_WEIGHT_TOLERANCE, verdict);
    end
    $display("FIGURE %s: %0.1f B per cycle in all, %0d of 4 shares off target", test_name,
             real'(total) / real'(window), iso_misses);
  endtask

  // Corner case: the shared pool empty while VC 0 and VC 1 sit at their caps
  task automatic test_iso_pool_empty(int window);
    localparam int SMALL_SLOTS = 5;
    localparam int WRITE_CAP = 441 * ISO_MESSAGE_SLOTS;
    localparam int SMALL_CAP = ISO_SHARED_SLOTS - WRITE_CAP;
    int done_before[NUM_PORT], done_after[NUM_PORT];
    int cap[8];
    int limit[4] = '{16, 16, 64, 64};
    longint peak;
    cap = '{default: ISO_SHARED_SLOTS};
    cap[0] = WRITE_CAP;
    cap[1] = SMALL_CAP;
    reset_both(20);
    bring_up();
    iso_program(cap, limit, 32'h0101_0101);
    $display(
        "%s: instance 0 port 0 streams 256 B writes on class 0, port 1 64 B writes on class 1, ports 2 and 3 random traffic on classes 2 and 3",
        test_name);
    $display(
        "%s: HBM 1 holds classes 0 and 1, so VC 0 (cap %0d) and VC 1 (cap %0d) fill the %0d shared slots exactly before ports 2 and 3 start",
        test_name, WRITE_CAP, SMALL_CAP, ISO_SHARED_SLOTS);
    iso_requester(0, 100, 256, 0);
    iso_requester(1, 100, 64, 1);
    iso_requester(2, 50, 0, 2);
    iso_requester(3, 50, 0, 3);

    // Fill the shared pool with the two stalled classes alone
    iso_hold(1, 4'b0011);
    iso_start(NUM_MASTER'(4'b0011));
    iso_wait_occupancy(0, WRITE_CAP + 3 * ISO_MESSAGE_SLOTS, 5 * iso_warmup(), "VC 0 at its cap");
    iso_wait_occupancy(1, SMALL_CAP + (ISO_RESERVED_SLOTS / SMALL_SLOTS) * SMALL_SLOTS, iso_warmup(),
                       "VC 1 at its cap");
    peak = iso_peak_shared(1);
    $display("[cycle %0d] shared pool of instance 1: peak %0d of %0d slots", cycle, peak,
             ISO_SHARED_SLOTS);
    if (peak != longint'(ISO_SHARED_SLOTS))
      fail($sformatf(
           "shared pool of instance 1 peaked at %0d of %0d slots: pool never empty",
           peak,
           ISO_SHARED_SLOTS
           ));
    iso_protocol_zero(1, "with the shared pool empty");

    // Start classes 2 and 3, which must complete through their reserved pools
    iso_start(NUM_MASTER'(4'b1100));
    wait_cycles(iso_warmup());
    for (int p = 2; p < NUM_PORT; p++) done_before[p] = iso_done(p);
    wait_cycles(window);
    for (int p = 2; p < NUM_PORT; p++) begin
      done_after[p] = iso_done(p);
      $display(
          "FIGURE %s: port %0d (class %0d) completed %0d transactions in %0d cycles with the shared pool empty",
          test_name, p, p, done_after[p] - done_before[p], window);
      if (done_after[p] == done_before[p])
        fail($sformatf("port %0d made no progress on its reserved pool for %0d cycles", p, window));
    end
    $display("[cycle %0d] VC 0 holds %0d slots, VC 1 %0d, shared pool peak %0d", cycle, iso_vc_occ(
             1, 0), iso_vc_occ(1, 1), iso_peak_shared(1));
    iso_protocol_zero(1, "after the window at an empty pool");

    // Release the stalled classes and check everything
    iso_hold(1, 4'b0000);
    iso_drain("release");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();
  endtask

  // Corner case: two VCs of 17-slot writes contend for a nearly empty shared pool
  task automatic test_iso_pool_contention(int per_port, int window);
    localparam int CAP = 4096;
    localparam int MARGIN = 2 * ISO_MESSAGE_SLOTS;
    int cap[8];
    longint deadline, waited;
    bit [12:0] shared_before[2], granted;
    cap = '{default: ISO_SHARED_SLOTS};
    cap[0] = CAP;
    cap[1] = CAP;
    reset_both(20);
    bring_up();
    iso_program(cap, '{default: 256}, 32'h0101_0101);
    $display(
        "%s: instance 0 ports 0 and 1 send 256 B full writes on class 0, ports 2 and 3 on class 1, %0d each",
        test_name, per_port);
    $display(
        "%s: HBM 1 takes nothing until the shared pool is full, then an address or beat in 3%% of cycles",
        test_name);
    for (int p = 0; p < NUM_PORT; p++) iso_requester(p, 100, 256, p / 2);

    // Fill the shared pool with HBM 1 stopped
    hcfg[1].ready_pct = 0;
    @(negedge clk);
    for (int p = 0; p < NUM_PORT; p++) begin
      mcfg[p].target = mstat[p].generated + per_port;
      mcfg[p].go = 1'b1;
    end
    deadline = cycle + 5 * longint'(iso_warmup());
    while (iso_peak_shared(
        1
    ) < longint'(ISO_SHARED_SLOTS - MARGIN) && cycle < deadline)
      wait_cycles(16);
    $display("[cycle %0d] instance 1 holds %0d and %0d slots on VCs 0 and 1, shared peak %0d",
             cycle, iso_vc_occ(1, 0), iso_vc_occ(1, 1), iso_peak_shared(1));
    if (iso_peak_shared(1) < longint'(ISO_SHARED_SLOTS - MARGIN))
      fail($sformatf("shared pool never came within %0d slots of full: corner not reached", MARGIN
           ));
    wait_cycles(ccfg[0].latency + ccfg[1].latency);

    // Free one write at a time so that both VCs contend for every freed message
    for (int v = 0; v < 2; v++) shared_before[v] = credit_sent[0][2*v+1];
    waited = g_inst[0].u_ep.u_link.u_slot_mon.slots_credit;
    hcfg[1].ready_pct = 3;
    $display("[cycle %0d] HBM 1 takes an address or beat in 3%% of cycles for %0d cycles", cycle,
             window);
    wait_cycles(window);
    waited = g_inst[0].u_ep.u_link.u_slot_mon.slots_credit - waited;
    $display(
        "FIGURE %s: instance 0 left %0d payload slots empty for want of credit while the pool was near empty",
        test_name, waited);
    for (int v = 0; v < 2; v++) begin
      granted = credit_sent[0][2*v+1] - shared_before[v];
      $display("FIGURE %s: VC %0d sent %0d shared-pool slots from the nearly empty pool",
               test_name, v, granted);
      if (granted == 0)
        fail($sformatf(
             "VC %0d took no shared-pool slots while it was near empty: corner not reached", v));
    end
    if (waited == 0) fail("instance 0 never waited for credit: corner not reached");
    iso_protocol_zero(1, "after the contention");

    // Drain at full speed and check everything
    hcfg[1].ready_pct = 90;
    iso_drain("contention");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();
  endtask

  // Class limits at reset while one class's read responses stall at HBM 1
  task automatic test_iso_class_stall(int window);
    localparam int STAGING_BYTES = 32768;
    localparam int READ_BYTES = 256;
    bit [31:0] value;
    int reads_before[NUM_PORT], writes_before[NUM_PORT];
    int held, last_held;
    longint deadline;
    reset_both(20);
    bring_up();

    // Keep every cap, limit and weight at its reset value
    for (int c = 0; c < 4; c++) begin
      apb_read(1, ISO_REG_CLASS_LIMIT + 12'(4 * c), value);
      if (value != 32'd256)
        fail($sformatf("instance 1 CLASS_LIMIT[%0d] reads %0d after reset, expected 256", c, value
             ));
      iso_limit[c] = 256;
    end
    for (int v = 0; v < 8; v++) iso_cap[v] = ISO_SHARED_SLOTS;
    $display("%s settings: VC_CAP %0d, CLASS_LIMIT 256, PORT_WEIGHT and VC weights 1 (reset values)",
             test_name, ISO_SHARED_SLOTS);
    $display(
        "%s: instance 0 port 0 reads 256 B on class 0, which HBM 1 never answers; ports 1 to 3 run random 64 to 256 B reads and writes on classes 1 to 3",
        test_name);
    iso_requester(0, 0, READ_BYTES, 0);
    for (int p = 1; p < NUM_PORT; p++) iso_requester(p, 50, 0, p);

    // Let class 0 take what it can at the inbound bridge
    iso_hold(1, 4'b0001);
    iso_start(NUM_MASTER'(4'b1111));
    wait_cycles(iso_warmup());
    deadline = cycle + 4 * longint'(iso_warmup());
    last_held = -1;
    held = g_inst[1].u_hbm.reads_held(0);
    while (held != last_held && cycle < deadline) begin
      last_held = held;
      wait_cycles(1000);
      held = g_inst[1].u_hbm.reads_held(0);
    end
    $display(
        "FIGURE %s: HBM 1 holds %0d class 0 reads (%0d B against a %0d B staging buffer), %0d transactions in all",
        test_name, held, held * READ_BYTES, STAGING_BYTES, hstat[1].active);

    // The other classes must keep completing reads and writes
    for (int p = 1; p < NUM_PORT; p++) begin
      reads_before[p]  = rd_done[p];
      writes_before[p] = wr_done[p];
    end
    wait_cycles(window);
    for (int p = 1; p < NUM_PORT; p++) begin
      $display(
          "FIGURE %s: port %0d (class %0d) completed %0d reads and %0d writes in %0d cycles with class 0 stalled",
          test_name, p, p, rd_done[p] - reads_before[p], wr_done[p] - writes_before[p], window);
      if (rd_done[p] == reads_before[p])
        fail($sformatf(
             "port %0d completed no read of class %0d in %0d cycles while class 0 held %0d reads at HBM 1",
             p,
             p,
             window,
             held
             ));
      if (wr_done[p] == writes_before[p])
        fail($sformatf(
             "port %0d completed no write of class %0d in %0d cycles while class 0 was stalled",
             p,
             p,
             window
             ));
    end
    iso_protocol_zero(1, "with class 0 stalled");

    // Release the class and check every response
    iso_hold(1, 4'b0000);
    iso_drain("stalled run");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();
  endtask

  // Set one requester to stream 64 B full writes or reads on class 0
  function automatic void iso_streamer(int m, int mode, int start);
    mcfg[m] = default_master_cfg();
    mcfg[m].mode = mode;
    mcfg[m].stream_start = start;
    mcfg[m].bready_pct = 100;
    mcfg[m].rready_pct = 100;
    mcfg[m].go = 1'b0;
    mcfg[m].target = mstat[m].generated;
  endfunction

  task automatic iso_wait_issued(bit [NUM_MASTER-1:0] active);
    bit busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = 1'b0;
      for (int m = 0; m < NUM_MASTER; m++)
        if (active[m] && (mstat[m].generated < mcfg[m].target || mstat[m].queued > 0)) busy = 1'b1;
    end
  endtask

  // A lone 64 B write must get its B response without a later write behind it
  task automatic test_merge_lone_write();
    localparam int BRIDGE_BOUND = 1024;
    localparam int READS_AFTER = 200;
    longint bound, sent, answered;
    int writes_before, beats_before;
    string after[2] = '{"nothing", "only reads of its port and class"};
    reset_both(20);
    bring_up();
    bound = longint'(ccfg[0].latency + ccfg[1].latency + hcfg[1].max_latency + BRIDGE_BOUND);
    $display(
        "%s: registers at reset values; instance 0 port 0 sends one 64 B full write on class 0, followed by %s, then by %s",
        test_name, after[0], after[1]);
    $display("%s: B must return within %0d cycles of the W beat (round trip, HBM latency and %0d)",
             test_name, bound, BRIDGE_BOUND);
    for (int variant = 0; variant < 2; variant++) begin
      iso_streamer(0, MODE_STREAM_WR, 512 * variant);
      writes_before = wr_done[0];
      beats_before = mstat[0].w_sent;
      wait_cycles(2);
      @(negedge clk);
      mcfg[0].target = mstat[0].generated + 1;
      mcfg[0].go = 1'b1;
      while (mstat[0].w_sent == beats_before) @(posedge clk);
      sent = cycle;

      // Follow the write with reads of the same source and class only
      if (variant == 1) begin
        mcfg[0].mode   = MODE_STREAM_RD;
        mcfg[0].target = mstat[0].generated + READS_AFTER;
      end
      while (wr_done[0] == writes_before && cycle < sent + bound + 1000) @(posedge clk);
      answered = cycle;
      if (wr_done[0] == writes_before)
        fail($sformatf(
             "lone write followed by %s: no B response %0d cycles after its W beat",
             after[variant],
             answered - sent
             ));
      else begin
        $display("FIGURE %s: lone write followed by %s answered %0d cycles after its W beat, bound %0d",
                 test_name, after[variant], answered - sent, bound);
        if (answered - sent > bound)
          fail($sformatf(
               "lone write followed by %s answered after %0d cycles, over the bound of %0d",
               after[variant],
               answered - sent,
               bound
               ));
      end
      iso_drain($sformatf("write %0d", variant + 1));
    end
    final_checks(1'b1);
    report_transactions();
  endtask

  // Four ports write the same 256 B blocks of their own ranges over and over on class 0
  task automatic test_merge_four_ports(int per_round);
    localparam int ROUNDS = 3;
    int overlap;
    reset_both(20);
    bring_up();
    $display(
        "%s: registers at reset values; instance 0 ports 0 to 3 stream %0d 64 B full writes on class 0, %0d times over the same addresses, then read them back",
        test_name, per_round, ROUNDS);
    for (int p = 0; p < NUM_PORT; p++) iso_streamer(p, MODE_STREAM_WR, 0);
    wait_cycles(2);
    for (int round = 0; round < ROUNDS; round++) begin
      @(negedge clk);
      for (int p = 0; p < NUM_PORT; p++) begin
        mcfg[p].target = mstat[p].generated + per_round;
        mcfg[p].go = 1'b1;
      end
      iso_wait_issued(NUM_MASTER'(4'b1111));
      overlap = outstanding[0] + outstanding[1] + outstanding[2] + outstanding[3];
      $display("[cycle %0d] round %0d issued, %0d writes outstanding", cycle, round, overlap);

      // Restart the stream so that the next round rewrites the same addresses
      @(negedge clk);
      for (int p = 0; p < NUM_PORT; p++) mcfg[p].go = 1'b0;
    end
    $display("COVER %s: %0d writes outstanding when the last round was issued", test_name,
             overlap);
    if (overlap <= NUM_PORT * per_round)
      fail($sformatf(
           "only %0d writes outstanding after the last round: no address was rewritten while its write was in flight",
           overlap
           ));
    iso_drain("writes");

    // Read every address back
    for (int p = 0; p < NUM_PORT; p++) begin
      iso_streamer(p, MODE_STREAM_RD, 0);
      mcfg[p].target = mstat[p].generated + per_round;
    end
    wait_cycles(2);
    @(negedge clk);
    for (int p = 0; p < NUM_PORT; p++) mcfg[p].go = 1'b1;
    iso_wait_issued(NUM_MASTER'(4'b1111));
    iso_drain("reads");
    final_checks(1'b1);
    report_transactions();
    $display("FIGURE %s: %0d writes reached HBM 1 in %0d bursts", test_name, ROUNDS * NUM_PORT *
             per_round, hstat[1].wr_bursts);
  endtask

  // A peer reset while HBM 1 holds AWREADY low and takes W beats ahead of the address
  task automatic test_merge_peer_reset(int per_port);
    longint deadline;
    int ahead;
    bit aw_waiting;
    reset_both(20);
    bring_up();
    $display(
        "%s: registers at reset values; instance 0 ports 0 to 3 stream 64 B full writes on class 0 while HBM 1 holds AWREADY low, then instance 0 is reset",
        test_name);
    for (int p = 0; p < NUM_PORT; p++) iso_streamer(p, MODE_STREAM_WR, 0);
    g_inst[1].u_hbm.hold_aw = 1'b1;
    wait_cycles(2);
    @(negedge clk);
    for (int p = 0; p < NUM_PORT; p++) begin
      mcfg[p].target = mstat[p].generated + per_port;
      mcfg[p].go = 1'b1;
    end

    // Wait for an address waiting at HBM 1 and for beats taken ahead of it
    deadline = cycle + 2 * longint'(ccfg[0].latency + ccfg[1].latency) + 4000;
    do begin
      wait_cycles(16);
      ahead = g_inst[1].u_hbm.beats_ahead();
      aw_waiting = g_inst[1].m_axi_awvalid === 1'b1;
    end while (!(aw_waiting && ahead > 0) && cycle < deadline);
    $display("COVER %s: HBM 1 took %0d W beats ahead of their AW, AWVALID %0d at the reset",
             test_name, ahead, aw_waiting);
    if (!aw_waiting) fail("no write address was waiting at HBM 1 when instance 0 was reset");
    if (ahead == 0)
      $display("%s: no W beat was presented ahead of its AW, so only the address-valid case is run",
               test_name);
    for (int p = 0; p < NUM_PORT; p++) mcfg[p].target = mstat[p].generated;

    // Release AWREADY once instance 1 has seen the peer reset
    apb_write(1, REG_IRQ_STATUS, 32'h1FF);
    apb_write(1, REG_IRQ_ENABLE, 32'h1 << IRQ_PEER_RESET);
    if (irq[1] !== 1'b0) fail("instance 1 raises its interrupt before the reset");
    fork
      reset_one(0, 40, 1'b0, -1);
      begin
        deadline = cycle + 2 * longint'(ccfg[0].latency + ccfg[1].latency) + 4000;
        while (irq[1] !== 1'b1 && cycle < deadline) @(negedge clk);
        $display("[cycle %0d] HBM 1 holds %0d W beats ahead of their AW at the peer reset", cycle,
                 g_inst[1].u_hbm.beats_ahead());
        wait_cycles(20);
        g_inst[1].u_hbm.hold_aw = 1'b0;
        $display("[cycle %0d] HBM 1 takes write addresses again, %0d W beats waiting", cycle,
                 g_inst[1].u_hbm.beats_ahead());
      end
    join
    check_stays_up(2 * ccfg[0].latency + 1500);

    // Write the same addresses in the new session and read them back
    @(negedge clk);
    for (int p = 0; p < NUM_PORT; p++) mcfg[p].target = mstat[p].generated + per_port;
    iso_wait_issued(NUM_MASTER'(4'b1111));
    iso_drain("writes of the new session");
    for (int p = 0; p < NUM_PORT; p++) begin
      iso_streamer(p, MODE_STREAM_RD, 0);
      mcfg[p].target = mstat[p].generated + per_port;
    end
    wait_cycles(2);
    @(negedge clk);
    for (int p = 0; p < NUM_PORT; p++) mcfg[p].go = 1'b1;
    iso_wait_issued(NUM_MASTER'(4'b1111));
    iso_drain("reads of the new session");
    final_checks(1'b0);
    reset_checks(test_name);
    report_transactions();
  endtask

  // Watchdogs and sizes of the tests in this file
  function automatic bit iso_setup();
    case (test_name)
      "class_stall_staging": watchdog = 60000;
      "merge_lone_write": watchdog = 30000;
      "merge_four_ports": begin
        watchdog = 40000;
        txns = 64;
      end
      "merge_peer_reset": begin
        watchdog = 50000;
        txns = 64;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

