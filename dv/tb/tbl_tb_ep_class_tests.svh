// Four-class write tests

  localparam bit [11:0] CLASS_REG_VC_WEIGHT_LO = 12'h020;
  localparam int CLASS_WRITE_BYTES = 256;
  localparam int CLASS_QUEUE_DEPTH = 8;
  localparam int CLASS_WARMUP = 4000;
  localparam int CLASS_WINDOW = 30000;
  localparam real CLASS_CAPACITY_TARGET = 90.0;

  // Set the requests each port of instance 0 keeps queued
  function automatic void class_queue_depth(int port, int depth);
    case (port)
      0: g_inst[0].g_port[0].u_master.queue_depth = depth;
      1: g_inst[0].g_port[1].u_master.queue_depth = depth;
      2: g_inst[0].g_port[2].u_master.queue_depth = depth;
      default: g_inst[0].g_port[3].u_master.queue_depth = depth;
    endcase
  endfunction

  // Write data taken at HBM 1 from one port of instance 0, AXI ID {port, class} with class p
  function automatic longint class_peer_bytes(int port);
    return g_inst[1].u_hbm.wr_bytes_id[4*port+port];
  endfunction

  // Saturated 256 B writes from instance 0's ports 0 to 3, port p on class p, measured at the peer
  task automatic test_class_writes(bit weighted, bit [31:0] vc_weights);
    bit [31:0] readback;
    longint start[NUM_PORT];
    longint moved[NUM_PORT];
    longint total, used, capacity;
    longint writes_issued, writes_answered;
    int weight[];
    real limit[], expected[];
    real share, target, deviation, bytes_per_cycle;
    int misses;
    string label, verdict;
    label = test_name;

    // Let HBM 1 take every beat at once and answer within 20 cycles
    for (int i = 0; i < NUM_INST; i++) begin
      hcfg[i].ready_pct   = 100;
      hcfg[i].rgap_pct    = 0;
      hcfg[i].min_latency = 1;
      hcfg[i].max_latency = 20;
    end
    reset_both(20);
    bring_up();
    iso_cap = '{default: ISO_SHARED_SLOTS};

    // Program the weights of instance 0 only
    if (weighted) apb_write(0, CLASS_REG_VC_WEIGHT_LO, vc_weights);
    apb_read(0, CLASS_REG_VC_WEIGHT_LO, readback);
    $display("%s: instance 0 VC_WEIGHT_LO %h, every other register of both instances at reset",
             label, readback);
    if (weighted && readback != vc_weights)
      fail($sformatf("VC_WEIGHT_LO of instance 0 reads %h after writing %h", readback, vc_weights));
    $display(
        "%s: instance 0 ports 0 to 3 keep %0d writes queued, %0d B INCR bursts of AWSIZE 6 with every strobe set, one ID per port, port p on class p; HBM 1 takes every AW and W beat at once and answers within 20 cycles; latency %0d each way",
        label, CLASS_QUEUE_DEPTH, CLASS_WRITE_BYTES, ccfg[0].latency);

    // Start the four ports and warm up
    for (int p = 0; p < NUM_PORT; p++) begin
      iso_requester(p, 100, CLASS_WRITE_BYTES, p);
      mcfg[p].only_id = 0;
      class_queue_depth(p, CLASS_QUEUE_DEPTH);
    end
    iso_start(NUM_MASTER'(4'b1111));
    wait_cycles(CLASS_WARMUP);

    // Measure the link from instance 0 and the write data taken at HBM 1
    for (int p = 0; p < NUM_PORT; p++) start[p] = class_peer_bytes(p);
    open_window();
    $display("[cycle %0d] %s: measuring 0->1 for %0d cycles after %0d", cycle, label, CLASS_WINDOW,
             CLASS_WARMUP);
    wait_cycles(CLASS_WINDOW);
    total = 0;
    for (int p = 0; p < NUM_PORT; p++) begin
      moved[p] = class_peer_bytes(p) - start[p];
      total += moved[p];
    end
    close_window();
    used = cstat[0].msg_slots;
    capacity = 15 * cstat[0].flits;
    report_link(0, label, 1'b1);
    report_link(1, label, 1'b0);
    bytes_per_cycle = real'(total) / real'(CLASS_WINDOW);
    $display("FIGURE %s: %0.1f B of write data per cycle at HBM 1 (%0d B in %0d cycles)", label,
             bytes_per_cycle, total, CLASS_WINDOW);

    // Drain, then check the memory, every response and the receive buffers
    iso_drain(label);
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();
    writes_issued   = 0;
    writes_answered = 0;
    for (int p = 0; p < NUM_PORT; p++) begin
      writes_issued += mstat[p].generated;
      writes_answered += wr_done[p];
    end
    $display("FIGURE %s: %0d writes issued on instance 0, %0d answered with their expected BRESP",
             label, writes_issued, writes_answered);
    if (writes_issued == 0 || writes_answered != writes_issued)
      fail($sformatf(
           "%0d writes issued on instance 0 and %0d answered", writes_issued, writes_answered));

    // Divide the write data by weight, a port carrying at most one 64 B beat a cycle
    if (total == 0) fail("no write data reached HBM 1 in the measured window");
    weight = new[NUM_PORT];
    limit  = new[NUM_PORT];
    for (int p = 0; p < NUM_PORT; p++) begin
      weight[p] = weighted ? fault_weight(vc_weights, p) : 1;
      limit[p]  = real'(ISO_BEAT_BYTES) * real'(CLASS_WINDOW);
    end
    tbl_tb_share_ref::fair_shares(real'(total), weight, limit, expected);

    // Compare each VC's share with its weighted share
    misses = 0;
    for (int p = 0; p < NUM_PORT; p++) begin
      share = (total > 0) ? 100.0 * real'(moved[p]) / real'(total) : 0.0;
      target = (total > 0) ? 100.0 * expected[p] / real'(total) : 0.0;
      deviation = (target > 0.0) ? 100.0 * (share - target) / target : 100.0;
      if (!weighted) begin
        $display(
            "FIGURE %s port %0d VC %0d: %0d B at HBM 1, %0.2f%% of the write data (no target at equal weights)",
            label, p, p, moved[p], share);
        continue;
      end
      verdict = (deviation <= ISO_WEIGHT_TOLERANCE && deviation >= -ISO_WEIGHT_TOLERANCE) ?
          "met" : "MISS";
      if (verdict != "met") misses++;
      $display(
          "FIGURE %s port %0d VC %0d weight %0d: %0d B at HBM 1, %0.2f%% of the write data against %0.2f%%, off by %0.2f%% of its share, target within %0.0f%%: %s",
          label, p, p, weight[p], moved[p], share, target, deviation, ISO_WEIGHT_TOLERANCE,
          verdict);
    end
    if (misses > 0)
      fail($sformatf(
           "%0d of 4 VC shares at HBM 1 more than %0.0f%% off their weighted shares",
           misses,
           ISO_WEIGHT_TOLERANCE
           ));

    // Fail a link that carries less than the use case's share of its flit capacity
    if (capacity == 0 || 100.0 * real'(used) / real'(capacity) < CLASS_CAPACITY_TARGET)
      fail($sformatf(
           "flit capacity used 0->1 %s, target >= %0.0f%%",
           pct(
               used, capacity
           ),
           CLASS_CAPACITY_TARGET
           ));
  endtask

  // Watchdogs of the tests in this file
  function automatic bit class_setup();
    case (test_name)
      "four_class_writes", "four_class_writes_weighted": watchdog = 80000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction
