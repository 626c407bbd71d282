// Weight, merged status, restart and register change tests

  localparam bit [11:0] FAULT_REG_VC_WEIGHT_LO = 12'h020;
  localparam bit [11:0] FAULT_REG_CLASS_LIMIT = 12'h060;
  localparam bit [1:0] FAULT_RESP_DECERR = 2'd3;
  localparam int FAULT_READ_CLASS = 2;
  localparam int FAULT_READ_PORT = 1;
  localparam int FAULT_LIMIT_HIGH = 64;
  localparam int FAULT_LIMIT_LOW = 8;
  localparam int FAULT_LIMIT_DELAY = 5;

  // Weight bytes as the arbiter must use them, a weight of 0 taken as 1
  function automatic int fault_weight(bit [31:0] weights, int index);
    return (weights[8*index+:8] == 8'd0) ? 1 : int'(weights[8*index+:8]);
  endfunction

  // Write data shares of instance 0's four ports against the weights of their ports or classes
  task automatic test_fault_weights(bit [31:0] port_weights, bit [31:0] vc_weights, int bytes,
                                    bit own_class, int warmup, int window);
    longint moved[NUM_MASTER];
    longint total;
    int weight[NUM_PORT];
    int weight_sum;
    int misses;
    real share, target, deviation;
    string verdict;
    for (int i = 0; i < NUM_INST; i++) begin
      hcfg[i].ready_pct   = 100;
      hcfg[i].rgap_pct    = 0;
      hcfg[i].min_latency = 1;
      hcfg[i].max_latency = 20;
    end
    reset_both(20);
    bring_up();
    iso_cap = '{default: ISO_SHARED_SLOTS};
    write_both(REG_PORT_WEIGHT, port_weights);
    write_both(FAULT_REG_VC_WEIGHT_LO, vc_weights);
    $display("%s settings on both instances: PORT_WEIGHT %h, VC_WEIGHT_LO %h", test_name,
             port_weights, vc_weights);
    $display(
        "%s: instance 0 ports 0 to 3 send saturated %0d B aligned full writes on %s, HBM 1 takes every address and beat at once and answers within 20 cycles",
        test_name, bytes, own_class ? "class p from port p" : "class 0");

    // Expected weights: VC p for port p on its own class, else port p within class 0
    weight_sum = 0;
    for (int p = 0; p < NUM_PORT; p++) begin
      weight[p] = own_class ? fault_weight(vc_weights, p) : fault_weight(port_weights, p);
      weight_sum += weight[p];
    end

    // Saturate, warm up and measure
    for (int p = 0; p < NUM_PORT; p++) iso_requester(p, 100, bytes, own_class ? p : 0);
    iso_start(NUM_MASTER'(4'b1111));
    wait_cycles(warmup);
    iso_window($sformatf("%s write shares", test_name), window, 1'b1, 1'b0, moved);
    iso_drain("weighted run");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();

    // Compare each share with its weight
    total = 0;
    for (int p = 0; p < NUM_PORT; p++) total += moved[p];
    if (total == 0) fail("no write data moved in the measured window");
    misses = 0;
    for (int p = 0; p < NUM_PORT; p++) begin
      share = (total > 0) ? 100.0 * real'(moved[p]) / real'(total) : 0.0;
      target = 100.0 * real'(weight[p]) / real'(weight_sum);
      deviation = 100.0 * (share - target) / target;
      verdict = (deviation <= ISO_WEIGHT_TOLERANCE && deviation >= -ISO_WEIGHT_TOLERANCE) ?
          "met" : "MISS";
      if (verdict != "met") misses++;
      $display(
          "FIGURE %s port %0d weight %0d: %0d B, %0.2f%% of the write data against %0.2f%%, off by %0.2f%% of its share, target within %0.0f%%: %s",
          test_name, p, weight[p], moved[p], share, target, deviation, ISO_WEIGHT_TOLERANCE,
          verdict);
    end
    $display("FIGURE %s: %0.1f B of write data per cycle, %0d of 4 shares off target", test_name,
             real'(total) / real'(window), misses);
    if (misses > 0)
      fail($sformatf(
           "%0d of 4 write data shares more than %0.0f%% off their weights",
           misses,
           ISO_WEIGHT_TOLERANCE
           ));
  endtask

  // Write data of each source port taken at HBM 1, AXI ID {port, class} with port p on class p
  function automatic longint fault_peer_bytes(int p);
    return g_inst[1].u_hbm.wr_bytes_id[4*p+p];
  endfunction

  // Write data shares at the peer of four ports on their own classes against the VC weights
  task automatic test_fault_vc_shares(bit [31:0] vc_weights, int bytes, int warmup, int window);
    longint at_port[NUM_MASTER];
    longint start[NUM_PORT];
    longint moved[NUM_PORT];
    longint total;
    int weight[];
    real limit[], expected[];
    int misses;
    real share, target, deviation;
    string verdict;
    for (int i = 0; i < NUM_INST; i++) begin
      hcfg[i].ready_pct   = 100;
      hcfg[i].rgap_pct    = 0;
      hcfg[i].min_latency = 1;
      hcfg[i].max_latency = 20;
    end
    reset_both(20);
    bring_up();
    iso_cap = '{default: ISO_SHARED_SLOTS};
    write_both(FAULT_REG_VC_WEIGHT_LO, vc_weights);
    $display("%s settings on both instances: VC_WEIGHT_LO %h, other registers at reset values",
             test_name, vc_weights);
    $display(
        "%s: instance 0 port p sends saturated %0d B aligned full INCR writes of one ID on class p, HBM 1 takes every address and beat at once and answers within 20 cycles, latency %0d",
        test_name, bytes, ccfg[0].latency);

    // Start the ports and warm up
    for (int p = 0; p < NUM_PORT; p++) begin
      iso_requester(p, 100, bytes, p);
      mcfg[p].only_id = 0;
    end
    iso_start(NUM_MASTER'(4'b1111));
    wait_cycles(warmup);

    // Count the write data that reaches HBM 1 from each port over the window
    for (int p = 0; p < NUM_PORT; p++) start[p] = fault_peer_bytes(p);
    iso_window($sformatf("%s write shares", test_name), window, 1'b1, 1'b0, at_port);
    total = 0;
    for (int p = 0; p < NUM_PORT; p++) begin
      moved[p] = fault_peer_bytes(p) - start[p];
      total += moved[p];
    end
    for (int p = 0; p < NUM_PORT; p++)
      $display("%s port %0d: %0d B of W data taken at the port, %0d B written at HBM 1, %0d cycles held back",
               test_name, p, at_port[p], moved[p], iso_held_back(p, 1'b1));
    iso_drain("weighted run");
    final_checks(1'b1);
    iso_pool_checks();
    report_transactions();

    // Divide what the peer took by weight, a port carrying at most one 64 B beat a cycle
    if (total == 0) fail("no write data reached HBM 1 in the measured window");
    weight = new[NUM_PORT];
    limit = new[NUM_PORT];
    for (int p = 0; p < NUM_PORT; p++) begin
      weight[p] = fault_weight(vc_weights, p);
      limit[p]  = real'(ISO_BEAT_BYTES) * real'(window);
    end
    tbl_tb_share_ref::fair_shares(real'(total), weight, limit, expected);

    // Compare each share with its weighted max-min share
    misses = 0;
    for (int p = 0; p < NUM_PORT; p++) begin
      share = 100.0 * real'(moved[p]) / real'(total);
      target = 100.0 * expected[p] / real'(total);
      deviation = 100.0 * (share - target) / target;
      verdict = (deviation <= ISO_WEIGHT_TOLERANCE && deviation >= -ISO_WEIGHT_TOLERANCE) ?
          "met" : "MISS";
      if (verdict != "met") misses++;
      $display(
          "FIGURE %s port %0d VC %0d weight %0d: %0d B at HBM 1, %0.2f%% of the write data against %0.2f%%, off by %0.2f%% of its share, target within %0.0f%%: %s",
          test_name, p, p, weight[p], moved[p], share, target, deviation, ISO_WEIGHT_TOLERANCE,
          verdict);
    end
    $display("FIGURE %s: %0.1f B of write data per cycle at HBM 1, %0d of 4 shares off target",
             test_name, real'(total) / real'(window), misses);
    if (misses > 0)
      fail($sformatf(
           "%0d of 4 write data shares at the peer more than %0.0f%% off their weighted shares",
           misses,
           ISO_WEIGHT_TOLERANCE
           ));
  endtask

  // Queue one full-width INCR read on instance 0's read port
  function automatic void fault_read(bit [5:0] id, bit [47:0] addr, int bytes, bit [1:0] resp);
    txn_t t;
    t = '0;
    t.id = id;
    t.addr = addr;
    t.len = 8'(bytes / 64 - 1);
    t.size = 3'd6;
    t.burst = BURST_INCR;
    t.qos = {2'(FAULT_READ_CLASS), 2'b00};
    t.user = die_id[1];
    t.exp_resp = resp;
    g_inst[0].g_port[FAULT_READ_PORT].u_master.enqueue(t);
  endfunction

  // Largest code of the 128 B HBM beats that bytes [first, first + bytes) of a block touch
  function automatic bit [1:0] fault_worst(bit [1:0] code[2], int first, int bytes);
    bit [1:0] worst;
    worst = RESP_OKAY;
    for (int half = first / 128; half <= (first + bytes - 1) / 128; half++)
    if (code[half] > worst) worst = code[half];
    return worst;
  endfunction

  task automatic fault_wait_reads(string label);
    longint deadline;
    deadline = cycle + 4 * longint'(ccfg[0].latency + ccfg[1].latency) + 4000;
    while ((total_outstanding() > 0 || mstat[FAULT_READ_PORT].queued > 0) && cycle < deadline)
      @(posedge clk);
    if (total_outstanding() > 0)
      fail($sformatf(
           "%s: %0d reads still outstanding at cycle %0d", label, total_outstanding(), cycle));
    else $display("[cycle %0d] %s: every read answered", cycle, label);
  endtask

  // Read pairs merged into one HBM burst whose two beats answer with different codes
  task automatic test_fault_merged_status(int random_pairs);
    localparam int FIXED_BLOCKS = 8;
    bit [47:0] base, block;
    bit [1:0] code[2];
    bit [1:0] first_resp, second_resp;
    int bursts_before, first, first_bytes, second_bytes, mixed, spanning;
    bit [ 1:0] codes[3] = '{RESP_OKAY, RESP_SLVERR, FAULT_RESP_DECERR};
    bit [63:0] rng;
    rng = rng_seed(400);
    for (int i = 0; i < NUM_INST; i++) begin
      hcfg[i].ready_pct = 100;
      hcfg[i].rgap_pct  = 0;
    end
    reset_both(20);
    bring_up();
    base = region_base(FAULT_READ_PORT);
    mcfg[FAULT_READ_PORT].rready_pct = 100;
    $display(
        "%s: registers at reset values; instance 0 port %0d reads 64 B at block + 0x40 and block + 0x80 of %0d 256 B blocks on class %0d, back to back",
        test_name, FAULT_READ_PORT, FIXED_BLOCKS, FAULT_READ_CLASS);
    $display("%s: HBM 1 answers bytes 0x00 to 0x7F of each block OKAY and 0x80 to 0xFF SLVERR",
             test_name);

    // Fixed codes: OKAY for the first read, SLVERR for the second
    bursts_before = hstat[1].rd_bursts;
    for (int k = 0; k < FIXED_BLOCKS; k++) begin
      block = base + 48'(256 * k);
      g_inst[1].u_hbm.beat_resp[block[47:7]] = RESP_OKAY;
      g_inst[1].u_hbm.beat_resp[block[47:7]+1] = RESP_SLVERR;
    end
    @(negedge clk);
    for (int k = 0; k < FIXED_BLOCKS; k++) begin
      block = base + 48'(256 * k);
      fault_read(6'(2 * k), block + 48'h40, 64, RESP_OKAY);
      fault_read(6'(2 * k + 1), block + 48'h80, 64, RESP_SLVERR);
    end
    fault_wait_reads("fixed codes");
    $display("FIGURE %s: %0d reads in %0d HBM bursts with fixed codes", test_name,
             2 * FIXED_BLOCKS, hstat[1].rd_bursts - bursts_before);
    bridge_reached("read pairs merged into one HBM burst with fixed codes",
                   2 * FIXED_BLOCKS - (hstat[1].rd_bursts - bursts_before));

    // Random codes per beat and random splits of a block into two contiguous reads
    $display(
        "%s: %0d more pairs of contiguous reads in their own blocks, each 128 B HBM beat answering OKAY, SLVERR or DECERR at random",
        test_name, random_pairs);
    bursts_before = hstat[1].rd_bursts;
    mixed = 0;
    spanning = 0;
    @(negedge clk);
    for (int k = 0; k < random_pairs; k++) begin
      block = base + 48'(256 * (FIXED_BLOCKS + k));
      for (int half = 0; half < 2; half++) begin
        code[half] = codes[int'(rng_next(rng)%64'd3)];
        g_inst[1].u_hbm.beat_resp[block[47:7]+41'(half)] = code[half];
      end
      first = 64 * int'(rng_next(rng) % 64'd3);
      first_bytes = 64 * (1 + int'(rng_next(rng) % 64'((256 - first) / 64 - 1)));
      second_bytes = 64 * (1 + int'(rng_next(rng) % 64'((256 - first - first_bytes) / 64)));
      first_resp = fault_worst(code, first, first_bytes);
      second_resp = fault_worst(code, first + first_bytes, second_bytes);
      if (first < 128 && first + first_bytes + second_bytes > 128 && code[0] != code[1]) mixed++;
      if (first < 128 && first + first_bytes > 128 && code[0] != code[1]) spanning++;
      fault_read(6'(2 * k), block + 48'(first), first_bytes, first_resp);
      fault_read(6'(2 * k + 1), block + 48'(first + first_bytes), second_bytes, second_resp);
    end
    fault_wait_reads("random codes");
    $display("FIGURE %s: %0d reads in %0d HBM bursts with random codes", test_name,
             2 * random_pairs, hstat[1].rd_bursts - bursts_before);
    bridge_reached("read pairs merged into one HBM burst with random codes",
                   2 * random_pairs - (hstat[1].rd_bursts - bursts_before));
    bridge_reached("pairs over both beats of a burst whose two beats differ", mixed);
    bridge_reached("reads over both beats whose two beats differ", spanning);
    final_checks(1'b1);
    report_transactions();
  endtask

  // Consumer requests of the receive buffer waiting at the cycle before a flush
  int fault_flush_waits[NUM_INST][2] = '{default: 0};

  // Request-consumer waits of each instance: the last 16 cycles (bit 0 the latest), and the
  // cycles and runs of waits in all
  bit [15:0] fault_wait_hist[NUM_INST] = '{default: 16'h0};
  longint fault_wait_cycles[NUM_INST] = '{default: 0};
  longint fault_wait_runs[NUM_INST][4] = '{default: 0};

  for (genvar i = 0; i < NUM_INST; i++) begin : g_fault_flush
    logic [1:0] waiting_q = 2'b00;
    int run = 0;
    always @(negedge clk) begin
      if (g_inst[i].u_ep.u_link.u_rxbuf.u_chk.lc_flush === 1'b1) begin
        for (int g = 0; g < 2; g++) if (waiting_q[g]) fault_flush_waits[i][g]++;
        if (test_name == "restart_under_responses" && fault_wait_hist[i] != '0)
          $display("[cycle %0d] instance %0d flushes, request-consumer waits in the 16 cycles before: %b",
                   cycle, i, fault_wait_hist[i]);
      end
      waiting_q = g_inst[i].u_ep.u_link.u_rxbuf.u_chk.cn_req_valid &
          ~g_inst[i].u_ep.u_link.u_rxbuf.u_chk.cn_req_ready;

      // Count the request-consumer waits by run length
      fault_wait_hist[i] = {fault_wait_hist[i][14:0], waiting_q[0] === 1'b1};
      if (waiting_q[0] === 1'b1) begin
        fault_wait_cycles[i]++;
        run++;
      end else if (run > 0) begin
        fault_wait_runs[i][(run > 4) ? 3 : run-1]++;
        run = 0;
      end
    end
  end

  // Rows that the row-write queue of instance i holds ahead of the first row of the VC its
  // request consumer waits for, or -1 when it does not wait on the queue. The queue writes at
  // most one row a cycle, so the consumer waits at least that many cycles more.
  function automatic int fault_rows_ahead(int i);
    bit waiting, ram_rows;
    bit [2:0] vc;
    bit [3:0] rd;
    int count;
    bit [2:0] entry_vc[16];
    if (i == 0) begin
      waiting = g_inst[0].u_ep.u_link.u_rxbuf.u_chk.cn_req_valid[0] === 1'b1 &&
          g_inst[0].u_ep.u_link.u_rxbuf.u_chk.cn_req_ready[0] === 1'b0;
      vc = g_inst[0].u_ep.u_link.u_rxbuf.cn_req_vc[2:0];
      ram_rows = g_inst[0].u_ep.u_link.u_rxbuf.u_list.rb_ram_nz_q[vc];
      rd = g_inst[0].u_ep.u_link.u_rxbuf.u_wq.wq_rd_q;
      count = int'(g_inst[0].u_ep.u_link.u_rxbuf.u_wq.wq_cnt_q);
      for (int e = 0; e < 16; e++) entry_vc[e] = g_inst[0].u_ep.u_link.u_rxbuf.u_wq.wq_vc_q[e];
    end else begin
      waiting = g_inst[1].u_ep.u_link.u_rxbuf.u_chk.cn_req_valid[0] === 1'b1 &&
          g_inst[1].u_ep.u_link.u_rxbuf.u_chk.cn_req_ready[0] === 1'b0;
      vc = g_inst[1].u_ep.u_link.u_rxbuf.cn_req_vc[2:0];
      ram_rows = g_inst[1].u_ep.u_link.u_rxbuf.u_list.rb_ram_nz_q[vc];
      rd = g_inst[1].u_ep.u_link.u_rxbuf.u_wq.wq_rd_q;
      count = int'(g_inst[1].u_ep.u_link.u_rxbuf.u_wq.wq_cnt_q);
      for (int e = 0; e < 16; e++) entry_vc[e] = g_inst[1].u_ep.u_link.u_rxbuf.u_wq.wq_vc_q[e];
    end
    if (!waiting || ram_rows) return -1;
    for (int e = 0; e < count; e++) if (entry_vc[4'(rd+4'(e))] == vc) return e;
    return -1;
  endfunction

  // Restart one side by software and let the requests caught by it end either way. The peer
  // must have PEER_RESET as its only enabled interrupt.
  task automatic fault_restart_now(int side);
    int peer_side, marked;
    longint deadline;
    bit [31:0] value;
    peer_side = 1 - side;
    apb_write(side, REG_LINK_CTRL, 32'h1);
    marked = 0;
    for (int p = 0; p < NUM_PORT; p++) marked += allow_reset_outcome(side * NUM_PORT + p);
    $display("[cycle %0d] instance %0d restarted by LINK_CTRL with %0d requests outstanding",
             cycle, side, marked);

    // Requests the peer takes before it sees the restart go to the old session
    deadline = cycle + 2 * longint'(ccfg[0].latency + ccfg[1].latency) + 4000;
    while (irq[peer_side] !== 1'b1 && cycle < deadline) @(negedge clk);
    if (irq[peer_side] !== 1'b1) fail($sformatf("instance %0d saw no peer reset", peer_side));
    marked = 0;
    for (int p = 0; p < NUM_PORT; p++) marked += allow_reset_outcome(peer_side * NUM_PORT + p);
    $display("[cycle %0d] instance %0d raised PEER_RESET with %0d requests outstanding", cycle,
             peer_side, marked);
    wait_up();
    apb_read(peer_side, REG_IRQ_STATUS, value);
    if (!value[IRQ_PEER_RESET])
      fail($sformatf("instance %0d: IRQ_STATUS %h without PEER_RESET", peer_side, value));
    for (int i = 0; i < NUM_INST; i++) apb_write(i, REG_IRQ_ENABLE, 32'h1FF);
  endtask

  // Restart the side whose request consumer will still wait on its row-write queue in the cycle
  // before the flush. A LINK_CTRL write started now flushes four cycles later, and three rows
  // ahead of the consumer's own keep it waiting that long.
  localparam int FAULT_AIM_ROWS = 3;
  localparam int FAULT_AIM_LIMIT = 20000;
  localparam int FAULT_AIM_HITS = 2;

  task automatic fault_restart_aimed(int fallback, bit aim, output bit aimed);
    longint deadline;
    int side, ahead;
    for (int i = 0; i < NUM_INST; i++) begin
      apb_write(i, REG_IRQ_STATUS, 32'h1FF);
      apb_write(i, REG_IRQ_ENABLE, 32'h1 << IRQ_PEER_RESET);
    end
    credit_check_after = 64'h7FFF_FFFF_FFFF_FFFF;
    deadline = aim ? cycle + FAULT_AIM_LIMIT : cycle;
    side = -1;
    while (side < 0 && cycle < deadline) begin
      @(negedge clk);
      for (int i = 0; i < NUM_INST && side < 0; i++) begin
        ahead = fault_rows_ahead(i);
        if (ahead >= FAULT_AIM_ROWS) side = i;
      end
    end
    aimed = side >= 0;
    if (aimed)
      $display("[cycle %0d] instance %0d request consumer waits behind %0d queued rows", cycle,
               side, ahead);
    else begin
      side = fallback;
      if (aim)
        $display("[cycle %0d] no request consumer waited behind %0d queued rows in %0d cycles",
                 cycle, FAULT_AIM_ROWS, FAULT_AIM_LIMIT);
    end
    if (total_outstanding() == 0) fail("no transaction outstanding at the restart");
    fault_restart_now(side);
  endtask

  // Software restarts while both sides read responses and requests out of their receive buffers.
  // Instance 0 writes and instance 1 reads 64 bytes, so that instance 0 receives one-slot read
  // requests and write responses on all eight VCs and its tail rows fill together.
  task automatic test_fault_restart(int restarts, int per_port);
    bit [63:0] rng;
    int gap, aimed_count = 0;
    bit aimed;
    rng = rng_seed(410);
    reset_both(20);
    bring_up();
    link_check_start();
    for (int m = 0; m < NUM_MASTER; m++) begin
      iso_requester(m, (m < NUM_PORT) ? 100 : 0, 64, -1);
      mcfg[m].target = ISO_ENDLESS;
      mcfg[m].rready_pct = 50;
    end
    $display(
        "%s: 64-byte writes from instance 0 and reads from instance 1, RREADY high in half the cycles; %0d restarts by LINK_CTRL, the first %0d that come within %0d cycles aimed at a request consumer waiting on its row-write queue",
        test_name, restarts, FAULT_AIM_HITS, FAULT_AIM_LIMIT);
    fork
      run_phase({test_name, " with restarts"}, '1);
      begin
        wait_cycles(3000);
        for (int k = 0; k < restarts; k++) begin
          gap = 800 + int'(rng_next(rng) % 64'd801);
          wait_cycles(gap);
          fault_restart_aimed(k % 2, aimed_count < FAULT_AIM_HITS, aimed);
          if (aimed) aimed_count++;
        end
        $display("[cycle %0d] restarts done, %0d of %0d aimed", cycle, aimed_count, restarts);
        for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = mstat[m].generated;
      end
    join
    final_checks(1'b0);
    reset_checks(test_name);

    // New traffic on the last session must run clean
    for (int m = 0; m < NUM_MASTER; m++) begin
      mcfg[m] = default_master_cfg();
      mcfg[m].mode = MODE_RANDOM;
      mcfg[m].write_pct = 40;
      mcfg[m].rready_pct = 80;
      mcfg[m].fixed_pct = 0;
      mcfg[m].target = mstat[m].generated + per_port;
    end
    run_phase("traffic after the restarts", '1);
    final_checks(1'b0);
    reset_checks(test_name);
    link_quiet_check(test_name);
    link_report(test_name);
    report_transactions();
    for (int i = 0; i < NUM_INST; i++) begin
      $display(
          "COVER %s: instance %0d flushed %0d times with a request consumer and %0d times with a response consumer waiting on the receive buffer",
          test_name,
          i,
          fault_flush_waits[i][0],
          fault_flush_waits[i][1]
      );
      $display(
          "FIGURE %s: instance %0d request consumer waited on the receive buffer in %0d cycles, in runs of 1, 2, 3 and 4 or more cycles: %0d, %0d, %0d, %0d",
          test_name, i, fault_wait_cycles[i], fault_wait_runs[i][0], fault_wait_runs[i][1],
          fault_wait_runs[i][2], fault_wait_runs[i][3]);
    end
    bridge_reached("flushes with a request consumer waiting on the receive buffer",
                   fault_flush_waits[0][0] + fault_flush_waits[1][0]);
  endtask

  // Class 2 addresses taken at HBM 1, and those taken at or over the lowered limit
  bit fault_limit_watch = 1'b0;
  bit fault_limit_allowed[2] = '{default: 1'b0};
  int fault_limit_taken = 0;
  int fault_limit_over = 0;
  int fault_limit_under = 0;
  localparam int FAULT_LIMIT_TAKEN_ON = 8;

  always @(negedge clk) begin
    int ending, held, count;
    bit taking[2];
    if (fault_limit_watch) begin
      ending = 0;
      taking[0] = g_inst[1].m_axi_arvalid === 1'b1 && g_inst[1].m_axi_arready === 1'b1 &&
          g_inst[1].m_axi_arid[1:0] == 2'(FAULT_READ_CLASS);
      taking[1] = g_inst[1].m_axi_awvalid === 1'b1 && g_inst[1].m_axi_awready === 1'b1 &&
          g_inst[1].m_axi_awid[1:0] == 2'(FAULT_READ_CLASS);
      if (g_inst[1].m_axi_bvalid === 1'b1 && g_inst[1].m_axi_bready === 1'b1 &&
          g_inst[1].m_axi_bid[1:0] == 2'(FAULT_READ_CLASS))
        ending++;
      if (g_inst[1].m_axi_rvalid === 1'b1 && g_inst[1].m_axi_rready === 1'b1 &&
          g_inst[1].m_axi_rlast === 1'b1 && g_inst[1].m_axi_rid[1:0] == 2'(FAULT_READ_CLASS))
        ending++;

      // The addresses presented when the limit fell are taken as AXI requires
      held  = g_inst[1].u_hbm.class_active[FAULT_READ_CLASS] - ending;
      count = 0;
      for (int c = 0; c < 2; c++) begin
        if (!taking[c]) continue;
        fault_limit_taken++;
        if (fault_limit_allowed[c]) begin
          fault_limit_allowed[c] = 1'b0;
          $display(
              "[cycle %0d] HBM 1 takes the class %0d %s address presented before the change, %0d of the class outstanding",
              cycle, FAULT_READ_CLASS, (c == 0) ? "read" : "write", held);
        end else if (held + count >= FAULT_LIMIT_LOW) begin
          fault_limit_over++;
          $display(
              "[cycle %0d] HBM 1 takes a class %0d %s address with %0d of the class outstanding, CLASS_LIMIT %0d",
              cycle, FAULT_READ_CLASS, (c == 0) ? "read" : "write", held + count, FAULT_LIMIT_LOW);
        end else begin
          fault_limit_under++;
        end
        count++;
      end
    end
  end

  // CLASS_LIMIT lowered under the outstanding count while an address waits at the HBM port
  task automatic test_fault_class_limit();
    longint deadline;
    int presented;
    reset_both(20);
    bring_up();
    write_both(FAULT_REG_CLASS_LIMIT + 12'(4 * FAULT_READ_CLASS), 32'(FAULT_LIMIT_HIGH));
    hcfg[1].ready_pct   = 100;
    hcfg[1].min_latency = 1500;
    hcfg[1].max_latency = 2500;
    $display(
        "%s: CLASS_LIMIT[%0d] %0d on both instances; instance 0 ports 0 to 3 send random reads and writes on class %0d, HBM 1 answers after 1,500 to 2,500 cycles",
        test_name, FAULT_READ_CLASS, FAULT_LIMIT_HIGH, FAULT_READ_CLASS);
    for (int p = 0; p < NUM_PORT; p++) iso_requester(p, 50, 0, FAULT_READ_CLASS);
    iso_start(NUM_MASTER'(4'b1111));

    // Fill the class, then hold both address channels
    deadline = cycle + 20000;
    while (g_inst[1].u_hbm.class_active[FAULT_READ_CLASS] < FAULT_LIMIT_HIGH && cycle < deadline)
      @(negedge clk);
    g_inst[1].u_hbm.hold_ar = 1'b1;
    g_inst[1].u_hbm.hold_aw = 1'b1;
    $display("[cycle %0d] HBM 1 holds %0d class %0d transactions and holds ARREADY and AWREADY low",
             cycle, g_inst[1].u_hbm.class_active[FAULT_READ_CLASS], FAULT_READ_CLASS);
    if (g_inst[1].u_hbm.class_active[FAULT_READ_CLASS] < FAULT_LIMIT_HIGH)
      fail($sformatf(
           "class %0d never reached %0d outstanding: case not reached",
           FAULT_READ_CLASS,
           FAULT_LIMIT_HIGH
           ));

    // Wait for a completion and the next address behind it
    deadline = cycle + 2 * longint'(hcfg[1].max_latency) + 4000;
    do begin
      @(negedge clk);
      presented = 0;
      if (g_inst[1].m_axi_awvalid === 1'b1 && g_inst[1].m_axi_awid[1:0] == 2'(FAULT_READ_CLASS))
        presented++;
      if (g_inst[1].m_axi_arvalid === 1'b1 && g_inst[1].m_axi_arid[1:0] == 2'(FAULT_READ_CLASS))
        presented++;
    end while (!(presented > 0 && g_inst[1].u_hbm.class_active[FAULT_READ_CLASS] <
                 FAULT_LIMIT_HIGH) && cycle < deadline);
    $display("[cycle %0d] %0d class %0d addresses presented with %0d of the class outstanding",
             cycle, presented, FAULT_READ_CLASS, g_inst[1].u_hbm.class_active[FAULT_READ_CLASS]);
    if (presented == 0)
      fail("no class 2 address was presented after a completion: case not reached");

    // Lower the limit, then take the waiting addresses five cycles later. An address presented
    // by then is held as AXI requires, so it is taken whatever the count.
    fault_limit_watch = 1'b1;
    apb_write(1, FAULT_REG_CLASS_LIMIT + 12'(4 * FAULT_READ_CLASS), 32'(FAULT_LIMIT_LOW));
    $display("[cycle %0d] CLASS_LIMIT[%0d] of instance 1 written to %0d", cycle, FAULT_READ_CLASS,
             FAULT_LIMIT_LOW);
    wait_cycles(FAULT_LIMIT_DELAY);
    @(negedge clk);
    fault_limit_allowed[0] = g_inst[1].m_axi_arvalid === 1'b1 &&
        g_inst[1].m_axi_arid[1:0] == 2'(FAULT_READ_CLASS);
    fault_limit_allowed[1] = g_inst[1].m_axi_awvalid === 1'b1 &&
        g_inst[1].m_axi_awid[1:0] == 2'(FAULT_READ_CLASS);
    g_inst[1].u_hbm.hold_ar = 1'b0;
    g_inst[1].u_hbm.hold_aw = 1'b0;
    $display("[cycle %0d] HBM 1 takes addresses again", cycle);

    // Let the class drain under the new limit and issue again
    deadline = cycle + 4 * longint'(hcfg[1].max_latency) + 8000;
    while (fault_limit_under < 2 * FAULT_LIMIT_LOW && cycle < deadline) wait_cycles(16);
    $display(
        "FIGURE %s: %0d class %0d addresses taken after the change, %0d under the limit of %0d, %0d at or over it",
        test_name, fault_limit_taken, FAULT_READ_CLASS, fault_limit_under, FAULT_LIMIT_LOW,
        fault_limit_over);
    bridge_reached("class 2 addresses taken under the lowered limit", fault_limit_under);

    // The bridge may still issue what it had taken on when the limit fell, at most
    // four transactions queued for HBM and four open write bursts
    if (fault_limit_over > FAULT_LIMIT_TAKEN_ON)
      fail($sformatf(
           "HBM 1 took %0d class %0d addresses at or over CLASS_LIMIT %0d after the change, at most %0d allowed",
           fault_limit_over,
           FAULT_READ_CLASS,
           FAULT_LIMIT_LOW,
           FAULT_LIMIT_TAKEN_ON
           ));

    // Drain at full speed and check everything
    fault_limit_watch   = 1'b0;
    hcfg[1].min_latency = 20;
    hcfg[1].max_latency = 120;
    iso_drain("class limit run");
    final_checks(1'b1);
    report_transactions();
  endtask

  // PORT_WEIGHT rewritten with random non-zero bytes while every port reads and writes
  task automatic test_fault_weight_rewrite(int per_port, int period);
    bit [63:0] rng;
    bit [31:0] weights;
    bit busy, waiting;
    int rewrites, rewrites_waiting;
    rng = rng_seed(420);
    reset_both(20);
    bring_up();
    set_all(MODE_RANDOM, per_port);
    for (int m = 0; m < NUM_MASTER; m++) begin
      mcfg[m].write_pct = 50;
      mcfg[m].fixed_pct = 0;
    end
    $display(
        "%s: random reads and writes on every port of both instances, PORT_WEIGHT of both rewritten every %0d cycles with random non-zero bytes",
        test_name, period);
    rewrites = 0;
    rewrites_waiting = 0;
    busy = 1'b1;
    fork
      begin
        run_phase(test_name, '1);
        busy = 1'b0;
      end
      while (busy) begin
        wait_cycles(period);
        if (!busy) break;
        for (int i = 0; i < NUM_INST; i++) begin
          for (int p = 0; p < NUM_PORT; p++) weights[8*p+:8] = 8'(1 + rng_next(rng) % 64'd255);
          waiting = (i == 0) ?
              (g_inst[0].u_ep.u_axi_out.u_chk.ob_src_valid &
               ~g_inst[0].u_ep.u_axi_out.u_chk.ob_src_ready) != '0 :
              (g_inst[1].u_ep.u_axi_out.u_chk.ob_src_valid &
               ~g_inst[1].u_ep.u_axi_out.u_chk.ob_src_ready) != '0;
          if (waiting) rewrites_waiting++;
          rewrites++;
          apb_write(i, REG_PORT_WEIGHT, weights);
        end
      end
    join
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b0);
    $display("COVER %s: %0d PORT_WEIGHT writes, %0d of them with a header row waiting at the link",
             test_name, rewrites, rewrites_waiting);
    bridge_reached("PORT_WEIGHT writes with a header row waiting at the link", rewrites_waiting);
  endtask

  // Watchdogs and sizes of the tests in this file
  function automatic bit fault_setup();
    case (test_name)
      "weight_zero_port", "weight_equal_ports", "weight_ratio_ports": watchdog = 60000;
      "weight_ratio_vcs": watchdog = 80000;
      "weight_vcs_at_peer": watchdog = 80000;
      "merged_read_status": begin
        watchdog = 40000;
        txns = 64;
      end
      "restart_under_responses": begin
        watchdog = 240000;
        txns = 200;
      end
      "class_limit_lowered": watchdog = 80000;
      "weight_rewrite_traffic": begin
        watchdog = 200000;
        txns = 1500;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction
