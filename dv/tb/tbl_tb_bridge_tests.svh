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

  // Watchdogs and sizes of the tests in this file
  function automatic bit bridge_setup();
    case (test_name)
      "class_stall_isolation": watchdog = 400000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction
