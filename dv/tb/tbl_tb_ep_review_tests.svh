// Endpoint arbiter review tests

  localparam int REVIEW_WARMUP = 4000;
  localparam int REVIEW_WINDOW = 30000;
  localparam int REVIEW_PACE_UNIT = 1000;
  localparam int REVIEW_READ_PACE = 570;
  localparam int REVIEW_READ_DEPTH = 4;
  localparam int REVIEW_WRITE_DEPTH = 8;
  localparam bit [31:0] REVIEW_PORT_WEIGHT = 32'h0101_013E;

  // Request shapes of instance 0's ports, all on class 0
  // Port 3's 16 B write starts 8 B into a slot, so it touches two data slots partly
  // and carries one strobe slot.
  int review_bytes[NUM_PORT] = '{16, 256, 160, 16};
  bit [2:0] review_size[NUM_PORT] = '{3'd4, 3'd6, 3'd5, 3'd3};
  int review_offset[NUM_PORT] = '{0, 0, 0, 8};
  int review_slots[NUM_PORT] = '{1, 17, 11, 4};
  int review_charge[NUM_PORT] = '{2, 17, 11, 4};

  bit review_feed = 1'b0;
  longint review_budget = 0;
  int review_line[NUM_PORT] = '{default: 0};

  // Queue one request of a port's shape on a free line of its region
  function automatic bit review_request(int port);
    txn_t t;
    int m, line;
    m = port;
    line = -1;
    for (int k = 0; k < NUM_LINES && line < 0; k++) begin
      if (!line_busy[m*NUM_LINES+review_line[port]]) line = review_line[port];
      review_line[port] = (review_line[port] + 1) % NUM_LINES;
    end
    if (line < 0) return 1'b0;
    t = '0;
    t.is_write = (port != 0);
    t.id = 6'(port == 0 ? mstat[m].generated % 8 : 0);
    t.qos = 4'h0;
    t.user = die_id[peer(0)];
    t.exp_resp = RESP_OKAY;
    t.has_line = 1'b1;
    t.line = 12'(line);
    t.addr = region_base(m) + 48'(line * LINE_BYTES + review_offset[port]);
    t.size = review_size[port];
    t.len = 8'(review_bytes[port] / (1 << review_size[port]) - 1);
    t.burst = BURST_INCR;
    case (port)
      0: g_inst[0].g_port[0].u_master.enqueue(t);
      1: g_inst[0].g_port[1].u_master.enqueue(t);
      2: g_inst[0].g_port[2].u_master.enqueue(t);
      default: g_inst[0].g_port[3].u_master.enqueue(t);
    endcase
    return 1'b1;
  endfunction

  // Requests queued at each port of instance 0
  function automatic int review_queued(int port);
    case (port)
      0: return g_inst[0].g_port[0].u_master.ar_q.size();
      1: return g_inst[0].g_port[1].u_master.aw_q.size();
      2: return g_inst[0].g_port[2].u_master.aw_q.size();
      default: return g_inst[0].g_port[3].u_master.aw_q.size();
    endcase
  endfunction

  // Pace port 0's reads by a budget per 1,000 cycles and keep the write ports full
  always @(negedge clk) begin
    if (review_feed) begin
      review_budget += longint'(REVIEW_READ_PACE);
      if (review_budget >= longint'(REVIEW_PACE_UNIT) && review_queued(0) < REVIEW_READ_DEPTH)
        if (review_request(0)) review_budget -= longint'(REVIEW_PACE_UNIT);
      for (int p = 1; p < NUM_PORT; p++)
        if (review_queued(p) < REVIEW_WRITE_DEPTH) void'(review_request(p));
    end
  end

  // Charge carried for a port: reads answered, or write bytes taken at HBM 1 with ID {port, class 0}
  function automatic longint review_charge_now(int port);
    if (port == 0) return longint'(rd_done[0]) * longint'(review_charge[0]);
    return g_inst[1].u_hbm.wr_bytes_id[4*port] / longint'(review_bytes[port]) *
        longint'(review_charge[port]);
  endfunction

  // Give ports 2 and 3 full 128 B and 64 B writes in 64 B beats, so the far side takes
  // no narrow beats
  function automatic void review_full_beats();
    review_bytes[2]  = 128;
    review_size[2]   = 3'd6;
    review_slots[2]  = 9;
    review_charge[2] = 9;
    review_bytes[3]  = 64;
    review_size[3]   = 3'd6;
    review_offset[3] = 0;
    review_slots[3]  = 5;
    review_charge[3] = 5;
  endfunction

  // Port 0 at 62 with paced 1-slot reads beside three weight-1 ports of writes, VC 0 only
  task automatic test_review_port_paced_62(bit full_beats);
    bit [31:0] readback;
    longint start[NUM_PORT], moved[NUM_PORT];
    longint total, used, capacity;
    int weight[];
    real limit[], expected[];
    real offered, share, target, deviation;
    int misses;
    string verdict;

    // Let HBM 1 take every beat at once and answer within 20 cycles
    for (int i = 0; i < NUM_INST; i++) begin
      hcfg[i].ready_pct   = 100;
      hcfg[i].rgap_pct    = 0;
      hcfg[i].min_latency = 1;
      hcfg[i].max_latency = 20;
    end
    if (full_beats) review_full_beats();
    for (int p = 0; p < NUM_PORT; p++) begin
      mcfg[p] = default_master_cfg();
      mcfg[p].bready_pct = 100;
      mcfg[p].rready_pct = 100;
    end
    reset_both(20);
    bring_up();
    iso_cap = '{default: ISO_SHARED_SLOTS};
    apb_write(0, REG_PORT_WEIGHT, REVIEW_PORT_WEIGHT);
    apb_read(0, REG_PORT_WEIGHT, readback);
    if (readback != REVIEW_PORT_WEIGHT)
      fail($sformatf("PORT_WEIGHT of instance 0 reads %h after writing %h", readback,
                     REVIEW_PORT_WEIGHT));

    // Each port offers at most one W beat a cycle, port 0 its paced reads
    weight = new[NUM_PORT];
    limit = new[NUM_PORT];
    offered = 0.0;
    for (int p = 0; p < NUM_PORT; p++) begin
      weight[p] = fault_weight(REVIEW_PORT_WEIGHT, p);
      if (p == 0) limit[p] = real'(REVIEW_READ_PACE) / real'(REVIEW_PACE_UNIT);
      else limit[p] = real'(review_slots[p]) * real'(1 << review_size[p]) /
          real'(review_bytes[p]);
      offered += limit[p];
      limit[p] = limit[p] * real'(review_charge[p]) / real'(review_slots[p]);
    end
    $display(
        "%s settings: instance 0 PORT_WEIGHT %h, every other register at reset, latency %0d each way, class 0 only, warm-up %0d cycles, window %0d cycles, %0.3f slots per cycle offered against the link's %0.3f",
        test_name, readback, ccfg[0].latency, REVIEW_WARMUP, REVIEW_WINDOW, offered,
        tbl_tb_share_ref::link_slot_rate());
    for (int p = 0; p < NUM_PORT; p++)
      $display(
          "%s port %0d: weight %0d, %0d B %s in beats of %0d B at offset %0d, %0d-slot messages charged %0d, %s, at most %0.3f charge per cycle",
          test_name, p, weight[p], review_bytes[p], p == 0 ? "reads" : "writes",
          1 << review_size[p], review_offset[p], review_slots[p], review_charge[p],
          p == 0 ? $sformatf("paced at %0d per %0d cycles, at most %0d queued", REVIEW_READ_PACE,
                             REVIEW_PACE_UNIT, REVIEW_READ_DEPTH) : "kept full", limit[p]);
    if (offered < tbl_tb_share_ref::link_slot_rate())
      fail($sformatf("the ports offer %0.3f slots per cycle, less than the link's %0.3f", offered,
                     tbl_tb_share_ref::link_slot_rate()));

    // Start the ports and warm up
    review_budget = 0;
    review_feed = 1'b1;
    $display("[cycle %0d] %s: ports started", cycle, test_name);
    wait_cycles(REVIEW_WARMUP);

    // Measure the link from instance 0 and the charge carried per port
    for (int p = 0; p < NUM_PORT; p++) start[p] = review_charge_now(p);
    open_window();
    $display("[cycle %0d] %s: measuring 0->1 for %0d cycles after %0d", cycle, test_name,
             REVIEW_WINDOW, REVIEW_WARMUP);
    wait_cycles(REVIEW_WINDOW);
    total = 0;
    for (int p = 0; p < NUM_PORT; p++) begin
      moved[p] = review_charge_now(p) - start[p];
      total += moved[p];
    end
    close_window();
    used = cstat[0].msg_slots;
    capacity = 15 * cstat[0].flits;
    report_link(0, test_name, 1'b1);
    report_link(1, test_name, 1'b0);

    // Stop the ports, then check the memory, every response and the receive buffers
    review_feed = 1'b0;
    iso_drain(test_name);
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();

    // Divide the charge carried by weighted max-min
    if (total == 0) fail("no charge carried in the measured window");
    for (int p = 0; p < NUM_PORT; p++) limit[p] = limit[p] * real'(REVIEW_WINDOW);
    tbl_tb_share_ref::fair_shares(real'(total), weight, limit, expected);
    misses = 0;
    for (int p = 0; p < NUM_PORT; p++) begin
      share = (total > 0) ? 100.0 * real'(moved[p]) / real'(total) : 0.0;
      target = (total > 0) ? 100.0 * expected[p] / real'(total) : 0.0;
      deviation = (target > 0.0) ? 100.0 * (share - target) / target : 100.0;
      verdict = tbl_tb_share_ref::share_within(share, target) ? "met" : "MISS";
      if (verdict != "met") misses++;
      $display(
          "FIGURE %s port %0d weight %0d: charge %0d, %0.2f%% of the charge against a weighted max-min share of %0.2f%%, off by %0.2f%% of its share, target within %0.0f%%: %s",
          test_name, p, weight[p], moved[p], share, target, deviation,
          tbl_tb_share_ref::SHARE_ALLOWANCE_PERCENT, verdict);
    end
    if (misses > 0)
      fail($sformatf("%0d of 4 port shares more than %0.0f%% off their weighted max-min shares",
                     misses, tbl_tb_share_ref::SHARE_ALLOWANCE_PERCENT));

    // Fail a link that carries less than the use case's share of its flit capacity
    $display("FIGURE %s flit capacity used 0->1: %s, target >= %0.0f%%: %s", test_name,
             pct(used, capacity), tbl_tb_share_ref::LINK_USE_TARGET,
             (capacity > 0 && 100.0 * real'(used) / real'(capacity) >=
              tbl_tb_share_ref::LINK_USE_TARGET) ? "met" : "MISS");
    if (capacity == 0 || 100.0 * real'(used) / real'(capacity) < tbl_tb_share_ref::LINK_USE_TARGET)
      fail($sformatf("flit capacity used 0->1 %s, target >= %0.0f%%", pct(used, capacity),
                     tbl_tb_share_ref::LINK_USE_TARGET));
  endtask

  // Watchdogs of the tests in this file
  function automatic bit review_setup();
    case (test_name)
      "weight_port_paced_62", "weight_port_paced_62_full": watchdog = 80000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction
