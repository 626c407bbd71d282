// Inbound bridge rate and class tests

  localparam int BRIDGE_PORT_READ_TAGS = 256;
  localparam int BRIDGE_LIST_ROOM = 8;

  // Keep the random requests of one requester off a class
  function automatic void bridge_avoid(int m, int class_value);
    case (m)
      0: g_inst[0].g_port[0].u_master.avoid_class = class_value;
      1: g_inst[0].g_port[1].u_master.avoid_class = class_value;
      2: g_inst[0].g_port[2].u_master.avoid_class = class_value;
      3: g_inst[0].g_port[3].u_master.avoid_class = class_value;
      4: g_inst[1].g_port[0].u_master.avoid_class = class_value;
      5: g_inst[1].g_port[1].u_master.avoid_class = class_value;
      6: g_inst[1].g_port[2].u_master.avoid_class = class_value;
      default: g_inst[1].g_port[3].u_master.avoid_class = class_value;
    endcase
  endfunction

  // Require a count that shows the test reached its case
  function automatic void bridge_reached(string what, longint count);
    $display("COVER %s: %0d %s", test_name, count, what);
    if (count <= 0) fail($sformatf("%s: none seen, case not reached", what));
  endfunction

  // Review case Q2: one class stalled at HBM 1 with a low CLASS_LIMIT, the others from every port
  task automatic test_class_stall_isolation(int window);
    localparam int STALLED = 0;
    localparam int LIMIT = 4;
    localparam int CAP = 1024;
    localparam int WAITING_CASE = BRIDGE_PORT_READ_TAGS - BRIDGE_LIST_ROOM + 1;
    int cap[8];
    int limit[4];
    longint fair[NUM_MASTER], seen[NUM_MASTER];
    longint fair_vc[NUM_INST][8];
    longint deadline;
    int waiting, waiting_most;
    reset_both(20);
    bring_up();
    cap = '{default: ISO_SHARED_SLOTS};
    cap[STALLED] = CAP;
    limit = '{default: 256};
    limit[STALLED] = LIMIT;
    iso_program(cap, limit, 32'h0101_0101);
    $display(
        "%s: instance 0 port 0 streams 64 B reads on class 0; the other seven ports run random 64 to 256 B reads and writes on classes 1 to 3",
        test_name);
    $display(
        "%s: a port's or VC's fair share is what it moves from the same request streams with class 0 answered, the mean of two runs",
        test_name);
    iso_requester(STALLED, 0, 64, 0);
    for (int m = 1; m < NUM_MASTER; m++) begin
      iso_requester(m, 50, 0, -1);
      bridge_avoid(m, STALLED);
    end

    // Measure the fair shares with class 0 answered
    iso_fair_runs("fair share, class 0 answered", '1, window, ~NUM_MASTER'(1 << STALLED),
                  {8'b1110_1110, 8'b1110_1110}, fair, fair_vc);
    if (iso_agreement > ISO_AGREEMENT_POINTS)
      fail($sformatf(
           "the two fair-share runs are %0.2f points apart, over %0.1f: the window is too short",
           iso_agreement,
           ISO_AGREEMENT_POINTS
           ));

    // Stall class 0 at HBM 1 until port 0 has used its read tags
    iso_hold(1, 4'b0001);
    iso_restart_streams();
    iso_start('1);
    deadline = cycle + 5 * longint'(iso_warmup());
    waiting = 0;
    while (waiting < WAITING_CASE && cycle < deadline) begin
      wait_cycles(16);
      waiting = mstat[STALLED].ar_sent - rd_done[STALLED] - g_inst[1].u_hbm.reads_held(STALLED);
    end
    $display(
        "[cycle %0d] port 0 has %0d class 0 reads taken and not yet at HBM 1, which holds %0d",
        cycle, waiting, g_inst[1].u_hbm.reads_held(STALLED));
    waiting_most = waiting;
    wait_cycles(iso_warmup());
    iso_window("class 0 stalled at HBM 1", window, 1'b1, 1'b1, seen);
    waiting = mstat[STALLED].ar_sent - rd_done[STALLED] - g_inst[1].u_hbm.reads_held(STALLED);
    if (waiting > waiting_most) waiting_most = waiting;
    $display("FIGURE %s: VC 0 of instance 1 holds %0d slots, peak %0d, cap %0d plus %0d reserved",
             test_name, iso_vc_occ(1, 0), iso_peak_vc(1, 0), CAP, ISO_RESERVED_SLOTS);
    iso_protocol_zero(1, "with class 0 stalled");

    // Release the class and check every response
    iso_hold(1, 4'b0000);
    iso_drain("stalled run");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();
    bridge_reached($sformatf(
                   "class 0 reads of port 0 waiting at the responder beyond the %0d that leave %0d list entries free",
                   WAITING_CASE - 1,
                   BRIDGE_LIST_ROOM
                   ), longint'(waiting_most - WAITING_CASE + 1));
    for (int m = 0; m < NUM_MASTER; m++) if (m != STALLED) iso_share(test_name, m, seen[m], fair[m]);
    for (int c = 1; c < 4; c++)
    for (int i = 0; i < NUM_INST; i++) begin
      iso_vc_share(test_name, i, c, fair_vc);
      iso_vc_share(test_name, i, c + 4, fair_vc);
    end
    $display("FIGURE %s: %0d of 19 shares (7 ports, 12 VCs) below target", test_name, iso_misses);
    if (iso_misses > 0)
      fail($sformatf("%0d of 19 shares below %0.0f%% of their fair share with class 0 stalled",
                     iso_misses, ISO_SHARE_TARGET));
  endtask

  localparam int BRIDGE_LINK_SLOTS = 15;
  localparam int BRIDGE_FLIT_CYCLES = 2;
  localparam real BRIDGE_LINK_TARGET = 90.0;

  // Message headers sent on each direction in the measurement window, by opcode
  longint bridge_headers[NUM_INST][4];
  longint bridge_port_turns[NUM_INST];
  longint bridge_window_seen[NUM_INST] = '{default: -1};
  int bridge_last_port[NUM_INST];

  for (genvar d = 0; d < NUM_INST; d++) begin : g_bridge_mon
    bit [1023:0] beat0;
    always @(posedge clk) begin
      bit [2047:0] flit;
      bit [ 127:0] header;
      if (bridge_window_seen[d] != window_start) begin
        bridge_window_seen[d] = window_start;
        bridge_port_turns[d] = 0;
        bridge_last_port[d] = -1;
        for (int k = 0; k < 4; k++) bridge_headers[d][k] = 0;
      end
      if (tx_valid[d] === 1'b1 && tx_ready[d] === 1'b1) begin
        if (tx_sof[d] === 1'b1) begin
          beat0 = tx_data[d];
        end else if (ccfg[d].measure) begin
          flit = {tx_data[d], beat0};
          if (flit[2:0] == 3'd1)
            for (int s = 1; s < 16; s++) begin
              if (flit[64+2*(s-1)+:2] != 2'd1) continue;
              header = flit[128*s+:128];
              bridge_headers[d][header[1:0]]++;
              if (header[1:0] != 2'd1) continue;
              if (bridge_last_port[d] >= 0 && int'(header[13:12]) != bridge_last_port[d])
                bridge_port_turns[d]++;
              bridge_last_port[d] = int'(header[13:12]);
            end
        end
      end
    end
  end

  // Stream shape of one requester
  function automatic void bridge_stream_shape(int m, int bytes, int stride);
    case (m)
      0: begin
        g_inst[0].g_port[0].u_master.stream_bytes  = bytes;
        g_inst[0].g_port[0].u_master.stream_stride = stride;
      end
      1: begin
        g_inst[0].g_port[1].u_master.stream_bytes  = bytes;
        g_inst[0].g_port[1].u_master.stream_stride = stride;
      end
      2: begin
        g_inst[0].g_port[2].u_master.stream_bytes  = bytes;
        g_inst[0].g_port[2].u_master.stream_stride = stride;
      end
      3: begin
        g_inst[0].g_port[3].u_master.stream_bytes  = bytes;
        g_inst[0].g_port[3].u_master.stream_stride = stride;
      end
      default: fail($sformatf("no stream shape for requester %0d", m));
    endcase
  endfunction

  // Print a figure against its target and fail on a miss
  function automatic void bridge_target(string name, real value, real target, string unit);
    string verdict;
    verdict = (value >= target) ? "met" : "MISS";
    $display("FIGURE %s: %0.2f%s, target >= %0.0f%s: %s", name, value, unit, target, unit, verdict);
    if (verdict != "met")
      fail($sformatf("%s: %0.2f%s, under the target of %0.0f%s", name, value, unit, target, unit));
  endfunction

  // Reads of one size streamed from instance 0 on class 0, measured on the return link
  task automatic test_read_stream(int bytes, int stride, int ports, int per_port);
    longint slots, capacity, responses, reads, bursts_before, port_beats[NUM_PORT];
    longint port_waits[NUM_PORT];
    bit unmerged;
    real used, rate, link_rate, port_ceiling;
    int msg_slots;
    reset_both(20);
    bring_up();
    hcfg[1].ready_pct = 100;
    hcfg[1].rgap_pct  = 0;
    $display(
        "%s: registers at reset values; instance 0 ports 0 to %0d stream %0d B reads on class 0, %0d each, addresses %0d B apart",
        test_name, ports - 1, bytes, per_port, (stride > bytes) ? stride : bytes);
    for (int p = 0; p < ports; p++) begin
      iso_streamer(p, MODE_STREAM_RD, 0);
      bridge_stream_shape(p, bytes, stride);
      mcfg[p].target = mstat[p].generated + per_port;
    end
    bursts_before = hstat[1].rd_bursts;
    for (int p = 0; p < ports; p++) begin
      port_beats[p] = iso_read_bytes[p] / ISO_BEAT_BYTES;
      port_waits[p] = mstat[p].ar_stall;
    end
    unmerged = bytes == 64 && stride >= 256;
    wait_cycles(2);
    run_window(test_name, NUM_MASTER'((1 << ports) - 1), warmup_cycles(ccfg[0].latency));
    slots = cstat[1].msg_slots;
    capacity = BRIDGE_LINK_SLOTS * cstat[1].flits;
    responses = bridge_headers[1][2];
    final_checks(1'b1);
    report_transactions();
    report_link(1, test_name, 1'b0);

    // Read responses on the return link against the link and the requesting ports
    msg_slots = 1 + bytes / 16;
    link_rate = real'(BRIDGE_LINK_SLOTS) / real'(BRIDGE_FLIT_CYCLES * msg_slots);
    rate = (window_cycles > 0) ? real'(responses) / real'(window_cycles) : 0.0;
    port_ceiling = 100.0 * real'(ports * msg_slots) * 64.0 / real'(bytes) /
        (real'(BRIDGE_LINK_SLOTS) / real'(BRIDGE_FLIT_CYCLES));
    if (port_ceiling > 100.0) port_ceiling = 100.0;
    for (int p = 0; p < ports; p++) begin
      port_beats[p] = iso_read_bytes[p] / ISO_BEAT_BYTES - port_beats[p];
      port_waits[p] = mstat[p].ar_stall - port_waits[p];
      $display(
          "FIGURE %s port %0d: %0d R beats and %0d cycles with ARVALID high and ARREADY low over the run",
          test_name, p, port_beats[p], port_waits[p]);
    end
    $display(
        "FIGURE %s: %0d read responses of %0d slots in %0d cycles, %0.3f per cycle; the link carries %0.3f per cycle",
        test_name, responses, msg_slots, window_cycles, rate, link_rate);
    $display(
        "FIGURE %s: %0d R beats per cycle at the requesting ports carry at most %0.2f%% of the return link's slots",
        test_name, ports, port_ceiling);
    reads = ports * per_port;
    $display("FIGURE %s: HBM 1 took %0d read bursts for %0d reads (%0.2f reads per burst)",
             test_name, hstat[1].rd_bursts - bursts_before, reads,
             real'(reads) / real'((hstat[1].rd_bursts > bursts_before) ?
             hstat[1].rd_bursts - bursts_before : 1));
    bridge_reached("read responses sent on 1->0 in the window", responses);
    if (unmerged && hstat[1].rd_bursts - bursts_before != reads)
      fail($sformatf(
           "%0d read bursts at HBM 1 for %0d reads that never share a 256 B block",
           hstat[1].rd_bursts - bursts_before,
           reads
           ));
    used = (capacity > 0) ? 100.0 * real'(slots) / real'(capacity) : 0.0;
    bridge_target($sformatf("%s flit capacity used 1->0 by read responses (%0d / %0d slots)",
                            test_name, slots, capacity), used, BRIDGE_LINK_TARGET, "%");
    if (unmerged)
      bridge_target($sformatf("%s read responses per cycle on 1->0, of the link's %0.3f",
                              test_name, link_rate), 100.0 * rate / link_rate,
                    BRIDGE_LINK_TARGET, "%");
  endtask

  // Requesting ports of the read streams, one unless +ports says otherwise
  function automatic int bridge_ports();
    int ports = 1;
    void'($value$plusargs("ports=%d", ports));
    if (ports < 1 || ports > NUM_PORT) begin
      fail($sformatf("+ports=%0d outside 1 to %0d", ports, NUM_PORT));
      ports = 1;
    end
    return ports;
  endfunction

  // Four ports of instance 0 stream 64 B full writes on class 0
  task automatic test_write_alternate(int per_port);
    longint slots, capacity, writes, turns, bursts_before;
    real used;
    reset_both(20);
    bring_up();
    hcfg[1].ready_pct = 100;
    $display(
        "%s: registers at reset values; instance 0 ports 0 to 3 stream 64 B full writes on class 0, %0d each",
        test_name, per_port);
    for (int p = 0; p < NUM_PORT; p++) begin
      iso_streamer(p, MODE_STREAM_WR, 0);
      mcfg[p].target = mstat[p].generated + per_port;
    end
    bursts_before = hstat[1].wr_bursts;
    wait_cycles(2);
    run_window(test_name, NUM_MASTER'(4'hF), warmup_cycles(ccfg[0].latency));
    slots = cstat[0].msg_slots;
    capacity = BRIDGE_LINK_SLOTS * cstat[0].flits;
    writes = bridge_headers[0][1];
    turns = bridge_port_turns[0];
    final_checks(1'b1);
    report_transactions();
    report_link(0, test_name, 1'b0);
    $display(
        "FIGURE %s: %0d write headers on 0->1 in the window, %0d followed a write of another port (%s)",
        test_name, writes, turns, pct(turns, (writes > 1) ? writes - 1 : 0));
    $display("FIGURE %s: %0d flits with three whole 64 B writes of %0d data flits (%s)", test_name,
             cstat[0].three_write_flits, cstat[0].data_flits,
             pct(cstat[0].three_write_flits, cstat[0].data_flits));
    $display("FIGURE %s: HBM 1 took %0d write bursts for %0d writes", test_name,
             hstat[1].wr_bursts - bursts_before, NUM_PORT * per_port);
    bridge_reached("writes on 0->1 that followed a write of another port", turns);
    used = (capacity > 0) ? 100.0 * real'(slots) / real'(capacity) : 0.0;
    bridge_target($sformatf("%s flit capacity used 0->1 (%0d / %0d slots)", test_name, slots,
                            capacity), used, BRIDGE_LINK_TARGET, "%");
  endtask

  // Write bursts of each class taken by HBM 1
  longint bridge_hbm_writes[4];
  always @(posedge clk)
    if (g_inst[1].m_axi_awvalid === 1'b1 && g_inst[1].m_axi_awready === 1'b1)
      bridge_hbm_writes[g_inst[1].m_axi_awid[1:0]]++;

  // Review case Q3: one read of a class whose writes take every freed transaction index
  task automatic test_read_wait_bound();
    localparam int LATENCY = 200;
    localparam int LIMIT = 8;
    localparam int CAP = 512;
    localparam int WRITE_SLOTS = 5;
    localparam int WRITES_AHEAD = (CAP + ISO_RESERVED_SLOTS) / WRITE_SLOTS;
    localparam int HBM_LATENCY = 40;
    localparam int BRIDGE_ALLOWANCE = 1024;

    // Both crossings, the writes ahead in its VC and its own HBM access, and the bridge allowance
    localparam int READ_WAIT_BOUND = 2 * LATENCY + (WRITES_AHEAD / LIMIT + 1) * HBM_LATENCY +
        BRIDGE_ALLOWANCE;
    localparam int WRITE_CYCLES = 8 * READ_WAIT_BOUND;
    int cap[8];
    int limit[4];
    int reads_before, read_index;
    longint taken, answered, writes_before, writes_during, give_up, waiting_slots;
    if (ccfg[0].latency != LATENCY || ccfg[1].latency != LATENCY)
      fail($sformatf("%s runs at L = %0d, the bound is stated for it", test_name, LATENCY));
    reset_both(20);
    bring_up();
    cap = '{default: ISO_SHARED_SLOTS};
    cap[0] = CAP;
    limit = '{default: 256};
    limit[0] = LIMIT;
    iso_program(cap, limit, 32'h0101_0101);
    hcfg[1].ready_pct = 100;
    hcfg[1].rgap_pct = 0;

    // Answer every write after the same latency, so that the class's indices are freed one at a
    // time rather than in bunches
    hcfg[1].min_latency = HBM_LATENCY;
    hcfg[1].max_latency = HBM_LATENCY;
    $display(
        "%s: instance 0 ports 1 to 3 stream 64 B full writes on class 0, each in a 256 B block of its own; port 0 then sends one 64 B read on class 0",
        test_name);
    $display(
        "%s: the read must end within %0d cycles of its AR: 2L, %0d rounds of the HBM latency of %0d for the %0d writes its VC can hold ahead of it and its own access, and %0d for the bridge",
        test_name, READ_WAIT_BOUND, WRITES_AHEAD / LIMIT + 1, HBM_LATENCY, WRITES_AHEAD,
        BRIDGE_ALLOWANCE);

    // Start the writes and let them queue in VC 0
    iso_streamer(0, MODE_STREAM_RD, 0);
    for (int p = 1; p < NUM_PORT; p++) begin
      iso_streamer(p, MODE_STREAM_WR, 0);
      bridge_stream_shape(p, 64, 256);
    end
    wait_cycles(2);
    @(negedge clk);
    for (int p = 1; p < NUM_PORT; p++) begin
      mcfg[p].target = ISO_ENDLESS;
      mcfg[p].go = 1'b1;
    end
    wait_cycles(iso_warmup());
    waiting_slots = iso_vc_occ(1, 0);
    $display("[cycle %0d] VC 0 of instance 1 holds %0d slots, %0d writes of class 0 at HBM 1",
             cycle, waiting_slots, bridge_hbm_writes[0]);

    // Send the read and time it from its AR to its last beat
    reads_before = rd_done[0];
    read_index = mstat[0].ar_sent;
    @(negedge clk);
    mcfg[0].target = mstat[0].generated + 1;
    mcfg[0].go = 1'b1;
    while (mstat[0].ar_sent == read_index) @(posedge clk);
    taken = cycle;
    writes_before = bridge_hbm_writes[0];
    give_up = taken + WRITE_CYCLES;
    while (rd_done[0] == reads_before && cycle < give_up) @(posedge clk);
    writes_during = bridge_hbm_writes[0] - writes_before;
    answered = cycle;

    // Stop the writes, then let a read still waiting finish
    @(negedge clk);
    for (int p = 1; p < NUM_PORT; p++) mcfg[p].target = mstat[p].generated;
    $display("[cycle %0d] writes stopped", cycle);
    while (rd_done[0] == reads_before && cycle < give_up + 8 * READ_WAIT_BOUND) @(posedge clk);
    if (rd_done[0] != reads_before && answered >= give_up) answered = cycle;
    iso_drain("writes and the read");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();
    $display(
        "FIGURE %s: HBM 1 took %0d class 0 writes from the read's AR until it ended or the writes stopped (%0.3f per cycle), CLASS_LIMIT %0d",
        test_name, writes_during, real'(writes_during) / real'((answered > taken) ?
        answered - taken : 1), LIMIT);
    bridge_reached("slots of class 0 writes waiting in VC 0 of instance 1 when the read was sent",
                   waiting_slots);
    bridge_reached("class 0 writes issued at HBM 1 while the read waited", writes_during);
    if (rd_done[0] == reads_before) begin
      fail($sformatf("the read taken at cycle %0d never ended, writes stopped at cycle %0d", taken,
                     give_up));
    end else begin
      $display("FIGURE %s: the read ended %0d cycles after its AR, bound %0d: %s", test_name,
               answered - taken, READ_WAIT_BOUND,
               (answered - taken <= READ_WAIT_BOUND) ? "met" : "MISS");
      if (answered - taken > READ_WAIT_BOUND)
        fail($sformatf("the read ended %0d cycles after its AR, over the bound of %0d",
                       answered - taken, READ_WAIT_BOUND));
    end
  endtask

  // Watchdogs and sizes of the tests in this file
  function automatic bit bridge_setup();
    case (test_name)
      "read_stream_64": begin
        watchdog = 80000;
        txns = 8000;
      end
      "read_stream_128": begin
        watchdog = 80000;
        txns = 4000;
      end
      "read_stream_256": begin
        watchdog = 80000;
        txns = 2000;
      end
      "read_unmerged_one_port": begin
        watchdog = 80000;
        txns = 8000;
      end
      "write_four_ports_alternate": begin
        watchdog = 60000;
        txns = 3000;
      end
      "class_stall_isolation": watchdog = 400000;
      "read_wait_bound": watchdog = 150000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction
