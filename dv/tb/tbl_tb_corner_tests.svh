// Endpoint response, receive-row and tracker corner tests

  localparam bit [11:0] CORNER_REG_VC_CAP = 12'h040;
  localparam int CORNER_PHASE = 1500;
  localparam int CORNER_RESERVED = 64;
  localparam int CORNER_MAX_SLOTS = 19;

  // Request shapes made by the corner feeder
  localparam int CORNER_EVERY_LENGTH = 0;
  localparam int CORNER_SLOT_SIZES = 1;

  // Ready patterns, one per port and channel, rotated every phase
  localparam int READY_HIGH = 0;
  localparam int READY_STALL1 = 1;
  localparam int READY_STALL2 = 2;
  localparam int READY_STALLN = 3;
  localparam int READY_TOGGLE = 4;
  localparam int READY_RANDOM = 5;
  localparam int READY_KINDS = 6;

  bit corner_feed = 1'b0;
  int corner_shape = CORNER_EVERY_LENGTH;
  int corner_ids = 64;
  int corner_depth = 4;
  int corner_write_pct = 50;
  bit corner_own_class = 1'b0;
  bit [63:0] corner_rng[NUM_MASTER];
  int corner_line[NUM_MASTER] = '{default: 0};

  bit corner_patterns = 1'b0;
  bit corner_level[NUM_MASTER][2];
  int corner_left[NUM_MASTER][2] = '{default: 0};

  function automatic int corner_pick(int m, int span);
    return (span <= 1) ? 0 : int'(rng_next(corner_rng[m]) % 64'(span));
  endfunction

  function automatic void corner_enqueue(int m, txn_t t);
    case (m)
      0: g_inst[0].g_port[0].u_master.enqueue(t);
      1: g_inst[0].g_port[1].u_master.enqueue(t);
      2: g_inst[0].g_port[2].u_master.enqueue(t);
      3: g_inst[0].g_port[3].u_master.enqueue(t);
      4: g_inst[1].g_port[0].u_master.enqueue(t);
      5: g_inst[1].g_port[1].u_master.enqueue(t);
      6: g_inst[1].g_port[2].u_master.enqueue(t);
      default: g_inst[1].g_port[3].u_master.enqueue(t);
    endcase
  endfunction

  function automatic int corner_queued(int m);
    case (m)
      0: return g_inst[0].g_port[0].u_master.aw_q.size() + g_inst[0].g_port[0].u_master.ar_q.size();
      1: return g_inst[0].g_port[1].u_master.aw_q.size() + g_inst[0].g_port[1].u_master.ar_q.size();
      2: return g_inst[0].g_port[2].u_master.aw_q.size() + g_inst[0].g_port[2].u_master.ar_q.size();
      3: return g_inst[0].g_port[3].u_master.aw_q.size() + g_inst[0].g_port[3].u_master.ar_q.size();
      4: return g_inst[1].g_port[0].u_master.aw_q.size() + g_inst[1].g_port[0].u_master.ar_q.size();
      5: return g_inst[1].g_port[1].u_master.aw_q.size() + g_inst[1].g_port[1].u_master.ar_q.size();
      6: return g_inst[1].g_port[2].u_master.aw_q.size() + g_inst[1].g_port[2].u_master.ar_q.size();
      default:
      return g_inst[1].g_port[3].u_master.aw_q.size() + g_inst[1].g_port[3].u_master.ar_q.size();
    endcase
  endfunction

  // Find a line of the requester's region with nothing outstanding on it
  function automatic int corner_free_line(int m);
    for (int k = 0; k < 16; k++) begin
      corner_line[m] = (corner_line[m] + 1 + corner_pick(m, 7)) % NUM_LINES;
      if (!line_busy[m*NUM_LINES+corner_line[m]]) return corner_line[m];
    end
    return -1;
  endfunction

  // Shape request k as a read for even k and a write for odd k, of length k/2 plus a start
  // that is 64 apart on the four ports, so that 256 requests per port give every length
  // twice on each instance. The beats are the widest of at most 512 B that still fit one
  // line, or up to two sizes narrower.
  function automatic void corner_every_length(int m, int k, ref txn_t t);
    int widest, beat, total;
    t.is_write = k[0];
    t.len = 8'((k / 2 + 64 * (m % NUM_PORT) + 32 * (m / NUM_PORT)) % 256);
    widest = 6;
    while ((int'(t.len) + 1) << widest > LINE_BYTES) widest--;
    t.size = 3'(widest - corner_pick(m, (widest < 2) ? widest + 1 : 3));
    beat = 1 << t.size;
    total = (int'(t.len) + 1) * beat;
    t.addr = t.addr + 48'(corner_pick(m, (LINE_BYTES - total) / beat + 1) * beat);
  endfunction

  // Shape a read or write of 16 to 256 B in 16 B steps inside one 256 B block, so that its
  // message has every length from one to 19 slots
  function automatic void corner_slot_sizes(int m, ref txn_t t);
    int bytes, offset;
    t.is_write = corner_pick(m, 100) < corner_write_pct;
    bytes = 16 * (1 + corner_pick(m, 16));
    offset = 256 * corner_pick(m, 2) + 16 * corner_pick(m, (256 - bytes) / 16 + 1);
    t.size = (bytes % 64 == 0 && offset % 64 == 0) ? 3'd6 : 3'd4;
    t.len = 8'(bytes / (1 << t.size) - 1);
    t.addr = t.addr + 48'(offset);
  endfunction

  // Queue the next request of a requester, if a free line is found
  function automatic bit corner_request(int m);
    txn_t t;
    int line;
    int class_value;
    line = corner_free_line(m);
    if (line < 0) return 1'b0;
    t = '0;
    t.user = die_id[peer(m/NUM_PORT)];
    t.exp_resp = RESP_OKAY;
    t.id = 6'(corner_pick(m, corner_ids));
    class_value = corner_own_class ? m % NUM_PORT : corner_pick(m, 4);
    t.qos = {2'(class_value), 2'(corner_pick(m, 4))};
    t.has_line = 1'b1;
    t.line = 12'(line);
    t.addr = region_base(m) + 48'(line * LINE_BYTES);
    t.burst = BURST_INCR;
    if (corner_shape == CORNER_EVERY_LENGTH) corner_every_length(m, mstat[m].generated, t);
    else corner_slot_sizes(m, t);
    corner_enqueue(m, t);
    return 1'b1;
  endfunction

  // Keep each requester's queues topped up
  always @(negedge clk) begin
    if (corner_feed)
      for (int m = 0; m < NUM_MASTER; m++)
        if (mcfg[m].go && mstat[m].generated < mcfg[m].target && corner_queued(m) < corner_depth)
          void'(corner_request(m));
  end

  // Length of the next run at one ready level
  function automatic int corner_run(int m, int kind, bit level);
    case (kind)
      READY_STALL1: return level ? 1 + corner_pick(m, 7) : 1;
      READY_STALL2: return level ? 1 + corner_pick(m, 7) : 2;
      READY_STALLN: return level ? 1 + corner_pick(m, 16) : 3 + corner_pick(m, 62);
      default: return 1;
    endcase
  endfunction

  // Drive RREADY (channel 0) and BREADY (channel 1) of every port through the patterns. The
  // requester registers a ready of 100% or 0% on the next edge, so the pattern is exact.
  always @(negedge clk) begin
    int kind;
    bit level;
    if (corner_patterns)
      for (int m = 0; m < NUM_MASTER; m++) begin
        for (int c = 0; c < 2; c++) begin
          kind = int'((longint'(m) + longint'(3 * c) + cycle / CORNER_PHASE) % READY_KINDS);
          level = corner_level[m][c];
          if (kind == READY_HIGH) begin
            level = 1'b1;
          end else if (kind == READY_RANDOM) begin
            level = corner_pick(m, 2) == 1;
          end else if (corner_left[m][c] <= 1) begin
            level = !level;
            corner_left[m][c] = corner_run(m, kind, level);
          end else begin
            corner_left[m][c]--;
          end
          corner_level[m][c] = level;
          if (c == 0) mcfg[m].rready_pct = level ? 100 : 0;
          else mcfg[m].bready_pct = level ? 100 : 0;
        end
      end
  end

  // Stalls seen at the ports: runs of valid without ready of one, two and more cycles,
  // and responses taken with ready toggling in the cycles before and after
  longint corner_stall_runs[NUM_INST][2][3] = '{default: 0};
  longint corner_toggle_takes[NUM_INST][2] = '{default: 0};

  for (genvar i = 0; i < NUM_INST; i++) begin : g_corner_ports
    int run[NUM_PORT][2] = '{default: 0};
    bit ready_before[NUM_PORT][2] = '{default: 1'b0};
    bit took_before[NUM_PORT][2] = '{default: 1'b0};
    always @(negedge clk) begin
      bit valid, ready;
      for (int p = 0; p < NUM_PORT; p++) begin
        for (int c = 0; c < 2; c++) begin
          valid = (c == 0) ? g_inst[i].s_axi_rvalid[p] === 1'b1 : g_inst[i].s_axi_bvalid[p] === 1'b1;
          ready = (c == 0) ? g_inst[i].s_axi_rready[p] === 1'b1 : g_inst[i].s_axi_bready[p] === 1'b1;
          if (valid && !ready) run[p][c]++;
          if (valid && ready && run[p][c] > 0) begin
            corner_stall_runs[i][c][(run[p][c] > 2) ? 2 : run[p][c]-1]++;
            run[p][c] = 0;
          end
          if (!valid) run[p][c] = 0;

          // Count a beat taken right after a stall cycle that followed another beat
          if (valid && ready && !ready_before[p][c] && took_before[p][c])
            corner_toggle_takes[i][c]++;
          if (ready) took_before[p][c] = valid;
          ready_before[p][c] = ready;
        end
      end
    end
  end

  // Messages at each receiver by the position at which they end in their VC's rows. Data
  // flits of a lossless run are taken in sequence, and a message's slots follow the ones
  // before it on its VC whichever flit carries them.
  typedef struct {
    longint ends_at[8];
    longint long_from_tail;
    longint vc_change_partial;
    longint lengths;
    longint full_flits;
    longint mixed_flits;
    longint messages;
  } corner_rows_t;

  corner_rows_t corner_rows[NUM_INST];
  bit corner_rows_on = 1'b0;

  function automatic void corner_rows_clear();
    for (int d = 0; d < NUM_INST; d++) begin
      for (int p = 0; p < 8; p++) corner_rows[d].ends_at[p] = 0;
      corner_rows[d].long_from_tail = 0;
      corner_rows[d].vc_change_partial = 0;
      corner_rows[d].lengths = 0;
      corner_rows[d].full_flits = 0;
      corner_rows[d].mixed_flits = 0;
      corner_rows[d].messages = 0;
    end
  endfunction

  for (genvar d = 0; d < NUM_INST; d++) begin : g_corner_rows
    bit have_beat0 = 1'b0;
    bit [1023:0] beat0;
    bit [9:0] next_seq = 10'd0;
    int position[8] = '{default: 0};
    int last_vc = -1;
    int last_end = 7;

    // Take one data flit in sequence order
    function automatic void take_flit(bit [2047:0] flit);
      bit [127:0] header;
      bit [1:0] kind;
      int data, slots, vc, first, end_pos, used;
      bit [7:0] vcs;
      if (flit[2:0] != 3'd1 || flit[17:8] != next_seq) return;
      next_seq++;
      used = 0;
      vcs = '0;
      for (int s = 1; s < 16; s++) begin
        kind = flit[64+2*(s-1)+:2];
        if (kind != 2'd0) used++;
        if (kind != 2'd1) continue;
        header = flit[128*s+:128];
        vc = int'(header[4:2]);
        vcs[vc] = 1'b1;
        data = (header[1:0] == 2'd1 || header[1:0] == 2'd2) ? int'(header[10:6]) : 0;
        slots = 1 + data + ((header[1:0] == 2'd1 && header[11]) ? ((data <= 8) ? 1 : 2) : 0);
        first = position[vc];
        end_pos = (first + slots - 1) % 8;
        position[vc] = (first + slots) % 8;
        if (!corner_rows_on) continue;
        corner_rows[1-d].messages++;
        corner_rows[1-d].ends_at[end_pos]++;
        corner_rows[1-d].lengths |= longint'(1) << slots;
        if (slots >= 18 && first >= 6) corner_rows[1-d].long_from_tail++;
        if (last_vc >= 0 && vc != last_vc && last_end != 7 && end_pos != 7)
          corner_rows[1-d].vc_change_partial++;
        last_vc  = vc;
        last_end = end_pos;
      end
      if (!corner_rows_on) return;
      if (used == 15) corner_rows[1-d].full_flits++;
      if ($countones(vcs) >= 3) corner_rows[1-d].mixed_flits++;
    endfunction

    always @(negedge clk) begin
      if (rst_n[1-d] !== 1'b1) begin
        have_beat0 = 1'b0;
        next_seq = 10'd0;
        position = '{default: 0};
        last_vc = -1;
        last_end = 7;
      end else if (rx_valid[d] === 1'b1) begin
        if (rx_sof[d] === 1'b1) begin
          beat0 = rx_data[d];
          have_beat0 = 1'b1;
        end else if (have_beat0) begin
          take_flit({rx_data[d], beat0});
          have_beat0 = 1'b0;
        end
      end
    end
  end

  // Fail a corner that the test was meant to reach and did not
  function automatic void corner_reached(string what, longint count);
    $display("COVER %s: %s %0d", test_name, what, count);
    if (count == 0) fail($sformatf("corner not reached: %s", what));
  endfunction

  function automatic void corner_report_ready();
    string names[2] = '{"R", "B"};
    for (int c = 0; c < 2; c++) begin
      corner_reached($sformatf("%s stalls of one cycle", names[c]),
                     corner_stall_runs[0][c][0] + corner_stall_runs[1][c][0]);
      corner_reached($sformatf("%s stalls of two cycles", names[c]),
                     corner_stall_runs[0][c][1] + corner_stall_runs[1][c][1]);
      corner_reached($sformatf("%s stalls of three cycles or more", names[c]),
                     corner_stall_runs[0][c][2] + corner_stall_runs[1][c][2]);
      corner_reached($sformatf("%s beats taken right after a one-cycle ready gap", names[c]),
                     corner_toggle_takes[0][c] + corner_toggle_takes[1][c]);
    end
  endfunction

  function automatic void corner_report_rows(int inst, bit required);
    string ends;
    ends = "";
    for (int p = 0; p < 8; p++) ends = {ends, $sformatf(" %0d", corner_rows[inst].ends_at[p])};
    $display("COVER %s: instance %0d received %0d messages, ending at row positions 0 to 7:%s",
             test_name, inst, corner_rows[inst].messages, ends);
    $display("COVER %s: instance %0d message lengths seen (bit n for n slots) %h", test_name,
             inst, corner_rows[inst].lengths);
    if (!required) return;
    corner_reached($sformatf("instance %0d messages ending one slot into a row", inst),
                   corner_rows[inst].ends_at[0]);
    corner_reached($sformatf("instance %0d 18 or 19 slot messages from tail position 6 or 7",
                             inst), corner_rows[inst].long_from_tail);
    corner_reached($sformatf("instance %0d back-to-back messages of different VCs in part rows",
                             inst), corner_rows[inst].vc_change_partial);
  endfunction

  // Set up both instances' requesters for the feeder
  task automatic corner_start(int shape, int per_port, int ids, int write_pct);
    corner_shape = shape;
    corner_ids = ids;
    corner_write_pct = write_pct;
    for (int m = 0; m < NUM_MASTER; m++) begin
      corner_rng[m] = rng_seed(700 + m);
      mcfg[m].mode = MODE_IDLE;
      mcfg[m].target = per_port;
      mcfg[m].partial_pct = 30;
    end
    corner_rows_clear();
    corner_rows_on = 1'b1;
    corner_feed = 1'b1;
  endtask

  // Reads and writes of every AXI length on every port, 64 IDs, RREADY and BREADY patterns
  task automatic test_corner_ready(int per_port);
    reset_both(20);
    bring_up();
    $display(
        "%s: every port of both instances makes reads and writes of every AxLEN (0 to 255) in one 512 B line, to 64 IDs on random classes; RREADY and BREADY of each port go through high, stalls of 1, 2 and 3 to 64 cycles, toggling and random, %0d cycles each",
        test_name, CORNER_PHASE);
    corner_patterns = 1'b1;
    corner_start(CORNER_EVERY_LENGTH, per_port, 64, 50);
    run_phase("every length under ready patterns", '1);
    corner_patterns = 1'b0;
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b0);
    corner_report_ready();
    corner_report_rows(0, 1'b0);
    corner_report_rows(1, 1'b0);
  endtask

  // Messages of one to 19 slots on every VC with caps, reserved pools and HBM stops
  task automatic test_corner_rows(int per_port, bit own_class);
    bit [31:0] readback;
    longint credit_before;
    longint credit_stalled = 0;
    longint peak[NUM_INST];
    longint limit;
    int caps[4] = '{0, 24, 200, 7552};
    reset_both(20);
    bring_up();
    for (int v = 0; v < 4; v++) begin
      apb_write(0, CORNER_REG_VC_CAP + 12'(4 * v), 32'(caps[v]));
      apb_write(1, CORNER_REG_VC_CAP + 12'(4 * (4 + v)), 32'(caps[v]));
      apb_read(0, CORNER_REG_VC_CAP + 12'(4 * v), readback);
      if (readback != 32'(caps[v]))
        fail($sformatf("instance 0 VC_CAP[%0d] reads %0d after writing %0d", v, readback, caps[v]));
    end
    $display(
        "%s: VC_CAP of request VCs 0 to 3 at instance 0 and of response VCs 4 to 7 at instance 1 set to 0, 24, 200 and 7552; reads and writes of 16 to 256 B in 16 B steps inside one 256 B block, 30%% of write beats partial, %s, RREADY and BREADY patterns",
        test_name, own_class ? "port p on class p" : "random classes");
    corner_own_class = own_class;
    corner_patterns = 1'b1;
    corner_start(CORNER_SLOT_SIZES, per_port, 16, 60);
    fork
      run_phase("one to 19 slot messages", '1);
      begin
        // Stop HBM 1 twice so that the request VCs at instance 1 fill up to their pools
        for (int k = 0; k < 2; k++) begin
          wait_cycles(3000);
          credit_before = g_inst[0].slots_now.credit;
          hcfg[1].ready_pct = 0;
          $display("[cycle %0d] HBM 1 takes nothing", cycle);
          wait_cycles(2500);
          hcfg[1].ready_pct = 90;
          credit_stalled += g_inst[0].slots_now.credit - credit_before;
          $display("[cycle %0d] HBM 1 takes requests again", cycle);
        end
      end
    join
    corner_patterns = 1'b0;
    corner_own_class = 1'b0;
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b0);
    // Check each capped VC's peak against its reserved pool plus its cap
    for (int v = 0; v < 8; v++) begin
      peak[0] = longint'(g_inst[1].u_ep.u_link.u_slot_mon.peak_vc[v]);
      peak[1] = longint'(g_inst[0].u_ep.u_link.u_slot_mon.peak_vc[v]);
      $display("FIGURE %s: peak slots of VC %0d: %0d at instance 1, %0d at instance 0", test_name,
               v, peak[0], peak[1]);
      limit = longint'(CORNER_RESERVED + caps[v%4]);
      if (peak[v/4] > limit)
        fail($sformatf("instance %0d held %0d slots of VC %0d, above its %0d reserved and cap of %0d",
                       1 - v / 4, peak[v/4], v, CORNER_RESERVED, caps[v%4]));
    end

    // A sender that waits on the reserved pool alone has less free than its next message
    if (longint'(g_inst[1].u_ep.u_link.u_slot_mon.peak_vc[0]) <= longint'(CORNER_RESERVED -
                                                                           CORNER_MAX_SLOTS))
      fail($sformatf("VC 0 at instance 1 peaked at %0d slots with VC_CAP 0, never near its %0d",
                     g_inst[1].u_ep.u_link.u_slot_mon.peak_vc[0], CORNER_RESERVED));
    corner_reached("payload slots sent empty 0->1 for lack of credit while HBM 1 stopped",
                   credit_stalled);
    corner_report_rows(0, 1'b1);
    corner_report_rows(1, 1'b1);
  endtask

  // Random traffic of every size from all 16 request sources and 4 response sources of
  // each instance at once, so that the row stores fill whole flits from many sources
  task automatic test_corner_sources(int per_port);
    reset_both(20);
    bring_up();
    set_all(MODE_RANDOM, per_port);
    for (int m = 0; m < NUM_MASTER; m++) begin
      mcfg[m].min_bytes = 16;
      mcfg[m].max_bytes = 256;
      mcfg[m].qos_change_pct = 60;
      mcfg[m].rready_pct = 100;
      mcfg[m].bready_pct = 100;
      mcfg[m].partial_pct = 20;
    end
    corner_rows_clear();
    corner_rows_on = 1'b1;
    $display(
        "%s: random reads and writes of 16 to 256 B on every port of both instances, IDs changing class on 60%% of requests, RREADY and BREADY high",
        test_name);
    run_phase("all sources", '1);
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b1);
    report_link(0, test_name, 1'b0);
    report_link(1, test_name, 1'b0);
    for (int d = 0; d < NUM_INST; d++) begin
      corner_reached($sformatf("flits to instance %0d with all 15 payload slots used", d),
                     corner_rows[d].full_flits);
      corner_reached($sformatf("flits to instance %0d with messages of three VCs or more", d),
                     corner_rows[d].mixed_flits);
    end
  endtask

  // Few IDs changing class on every request, HBM latency of 1 to 1,000 cycles, short reads
  // that use up the read tags, and ready patterns
  task automatic test_corner_trackers(int per_port);
    longint reorder_before, busy_before, ar_stall;
    for (int i = 0; i < NUM_INST; i++) begin
      hcfg[i].min_latency = 1;
      hcfg[i].max_latency = 1000;
    end
    reset_both(20);
    bring_up();
    $display(
        "%s: reads and writes of 16 to 256 B to 4 IDs per port on random classes, HBM latency 1 to 1000 cycles, RREADY and BREADY patterns",
        test_name);
    reorder_before = req_cover.cross_id_reorder;
    busy_before = req_cover.class_change_busy;
    corner_patterns = 1'b1;
    corner_depth = 8;
    corner_start(CORNER_SLOT_SIZES, per_port, 4, 40);
    run_phase("out-of-order responses", '1);
    corner_patterns = 1'b0;
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b0);
    ar_stall = 0;
    for (int m = 0; m < NUM_MASTER; m++) ar_stall += mstat[m].ar_stall;
    corner_reached("responses that overtook an older request of another ID",
                   req_cover.cross_id_reorder - reorder_before);
    corner_reached("requests made while their ID had one outstanding on another class",
                   req_cover.class_change_busy - busy_before);
    corner_reached("cycles with ARVALID held and ARREADY low", ar_stall);
    corner_report_ready();
  endtask

  `TBL_TEST("rsp_ready_patterns", test_corner_ready(txns))
  `TBL_TEST("rxbuf_tail_rows", test_corner_rows(txns, 1'b1))
  `TBL_TEST("rxbuf_tail_rows_mixed", test_corner_rows(txns, 1'b0))
  `TBL_TEST("rowram_all_sources", test_corner_sources(txns))
  `TBL_TEST("trk_out_of_order", test_corner_trackers(txns))
