// Receive framing test

module tb_rx_frame;

  localparam int CYCLE_LIMIT = 400000;
  localparam int NV = 8;

  localparam logic [2:0] FT_DATA = 3'd1;
  localparam logic [2:0] FT_INIT = 3'd4;

  localparam logic [1:0] SK_HDR = 2'd1;
  localparam logic [1:0] SK_DATA = 2'd2;
  localparam logic [1:0] SK_STRB = 2'd3;

  localparam logic [1:0] OP_READ = 2'd0;
  localparam logic [1:0] OP_WRITE = 2'd1;
  localparam logic [1:0] OP_READ_RSP = 2'd2;
  localparam logic [1:0] OP_WRITE_RSP = 2'd3;

  // Design under test: the link with one egress stream per VC, as in the
  // switch-port build

  logic clk;
  logic rst_n;
  logic pcs_rx_valid;
  logic pcs_rx_sof;
  logic [1023:0] pcs_rx_data;
  logic cfg_restart;
  logic [7:0] sw_rx_ready;

  wire pcs_tx_valid;
  wire pcs_tx_sof;
  wire [1023:0] pcs_tx_data;
  wire [7:0] src_ready;
  wire [7:0] rb_vc_avail;
  wire [7:0] cn_req_valid;
  wire [23:0] cn_req_vc;
  wire [7:0] cn_req_ready;
  wire [7:0] rb_rsp_valid;
  wire [23:0] rb_rsp_vc;
  wire [8191:0] rb_rsp_row;
  wire [23:0] rb_rsp_first;
  wire [31:0] rb_rsp_count;
  wire [7:0] cn_free_valid;
  wire [23:0] cn_free_vc;
  wire [7:0] cn_free_pool;
  wire [39:0] cn_free_cnt;
  wire lc_up;
  wire lc_initializing;
  wire lc_failed;
  wire lc_flush;
  wire ev_crc;
  wire ev_seq;
  wire ev_replay;
  wire ev_timeout;
  wire ev_sync;
  wire ev_protocol;
  wire ev_link_fail;
  wire ev_peer_reset;
  wire [7:0] sw_rx_valid;
  wire [8191:0] sw_rx_data;
  wire [31:0] sw_rx_nslots;
  wire [7:0] sw_rx_sop;
  wire [7:0] sw_rx_eop;

  tbl_link #(
      .NSRC           (8),
      .NCONS          (8),
      .SRC_VC         ({3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0}),
      .SRC_PORT       (16'd0),
      .KEEP_OPEN_MSG  (1),
      .GRANT_LEAD_ROWS(6)
  ) u_link (
      .clk               (clk),
      .rst_n             (rst_n),
      .pcs_tx_valid      (pcs_tx_valid),
      .pcs_tx_ready      (1'b1),
      .pcs_tx_sof        (pcs_tx_sof),
      .pcs_tx_data       (pcs_tx_data),
      .pcs_rx_valid      (pcs_rx_valid),
      .pcs_rx_sof        (pcs_rx_sof),
      .pcs_rx_data       (pcs_rx_data),
      .src_valid         (8'd0),
      .src_ready         (src_ready),
      .src_row           ('0),
      .src_nslots        ('0),
      .src_hdr           ('0),
      .src_eom           (8'd0),
      .rb_vc_avail       (rb_vc_avail),
      .cn_req_valid      (cn_req_valid),
      .cn_req_vc         (cn_req_vc),
      .cn_req_ready      (cn_req_ready),
      .rb_rsp_valid      (rb_rsp_valid),
      .rb_rsp_vc         (rb_rsp_vc),
      .rb_rsp_row        (rb_rsp_row),
      .rb_rsp_first      (rb_rsp_first),
      .rb_rsp_count      (rb_rsp_count),
      .cn_free_valid     (cn_free_valid),
      .cn_free_vc        (cn_free_vc),
      .cn_free_pool      (cn_free_pool),
      .cn_free_cnt       (cn_free_cnt),
      .cfg_vc_weight     ({8{8'd1}}),
      .cfg_port_weight   ({4{8'd1}}),
      .cfg_vc_cap        ({8{13'd7552}}),
      .cfg_credit_thresh (8'd16),
      .cfg_credit_timer  (8'd32),
      .cfg_sync_interval (16'd64),
      .cfg_replay_timeout(16'd2000),
      .cfg_retry_limit   (8'd8),
      .cfg_init_quiet    (16'd64),
      .cfg_restart       (cfg_restart),
      .lc_up             (lc_up),
      .lc_initializing   (lc_initializing),
      .lc_failed         (lc_failed),
      .lc_flush          (lc_flush),
      .ev_crc            (ev_crc),
      .ev_seq            (ev_seq),
      .ev_replay         (ev_replay),
      .ev_timeout        (ev_timeout),
      .ev_sync           (ev_sync),
      .ev_protocol       (ev_protocol),
      .ev_link_fail      (ev_link_fail),
      .ev_peer_reset     (ev_peer_reset)
  );

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_egress
      tbl_sw_egress #(
          .VC(gv)
      ) u_egress (
          .clk          (clk),
          .rst_n        (rst_n),
          .lc_flush     (lc_flush),
          .rb_vc_avail  (rb_vc_avail[gv]),
          .cn_req_valid (cn_req_valid[gv]),
          .cn_req_vc    (cn_req_vc[3*gv+:3]),
          .cn_req_ready (cn_req_ready[gv]),
          .rb_rsp_valid (rb_rsp_valid[gv]),
          .rb_rsp_row   (rb_rsp_row[1024*gv+:1024]),
          .rb_rsp_first (rb_rsp_first[3*gv+:3]),
          .rb_rsp_count (rb_rsp_count[4*gv+:4]),
          .cn_free_valid(cn_free_valid[gv]),
          .cn_free_vc   (cn_free_vc[3*gv+:3]),
          .cn_free_pool (cn_free_pool[gv]),
          .cn_free_cnt  (cn_free_cnt[5*gv+:5]),
          .sw_rx_valid  (sw_rx_valid[gv]),
          .sw_rx_ready  (sw_rx_ready[gv]),
          .sw_rx_data   (sw_rx_data[1024*gv+:1024]),
          .sw_rx_nslots (sw_rx_nslots[4*gv+:4]),
          .sw_rx_sop    (sw_rx_sop[gv]),
          .sw_rx_eop    (sw_rx_eop[gv])
      );
    end
  endgenerate

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Results

  int checks;
  int errors;
  longint cycle;
  string test_name;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 40) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Reference CRC-32, byte by byte

  function automatic logic [31:0] crc_update(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] c;
    c = crc ^ {24'd0, data};
    for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : (c >> 1);
    return c;
  endfunction

  function automatic logic [2047:0] seal(input logic [2047:0] flit);
    /* verilator no_inline_task */
    logic [  31:0] c;
    logic [2047:0] f;
    f = flit;
    f[127:96] = '0;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 256; i++) c = crc_update(c, f[8*i+:8]);
    f[127:96] = ~c;
    return f;
  endfunction

  // Beats toward the receiver, one per cycle

  logic beat_sof_q[$];
  logic [1023:0] beat_data_q[$];

  task automatic push_flit(input logic [2047:0] f);
    beat_sof_q.push_back(1'b1);
    beat_data_q.push_back(f[1023:0]);
    beat_sof_q.push_back(1'b0);
    beat_data_q.push_back(f[2047:1024]);
  endtask

  always @(negedge clk) begin
    pcs_rx_valid = 1'b0;
    pcs_rx_sof   = 1'b0;
    if (rst_n && beat_sof_q.size() > 0) begin
      pcs_rx_valid = 1'b1;
      pcs_rx_sof   = beat_sof_q.pop_front();
      pcs_rx_data  = beat_data_q.pop_front();
    end
  end

  function automatic logic [2047:0] init_flit(input bit ack);
    logic [2047:0] f;
    f = '0;
    f[2:0] = FT_INIT;
    f[4] = ack;
    for (int v = 0; v < NV; v++) f[128+16*v+:16] = 16'd64;
    f[256+:16] = 16'd7552;
    return seal(f);
  endfunction

  // Peer sender: a slot stream cut into data flits of 15 payload slots

  logic [1:0] tx_kind_q[$];
  logic [127:0] tx_data_q[$];
  logic [9:0] tx_seq;
  int gap_pct;

  task automatic send_flit(input int max_slots);
    logic [2047:0] f;
    f = '0;
    f[2:0] = FT_DATA;
    f[3] = 1'b1;
    f[17:8] = tx_seq;
    for (int s = 1; s < 16; s++) begin
      f[128*s+:128] = {$urandom(), $urandom(), $urandom(), $urandom()};
      if (s <= max_slots && tx_kind_q.size() > 0) begin
        f[64+2*(s-1)+:2] = tx_kind_q.pop_front();
        f[128*s+:128] = tx_data_q.pop_front();
      end
    end
    tx_seq++;
    push_flit(seal(f));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Send the queued slots, keeping the beat queue short
  task automatic flush_tx(input bit ragged);
    while (tx_kind_q.size() > 0) begin
      while (beat_sof_q.size() > 8) @(posedge clk);
      send_flit(ragged ? $urandom_range(15, 1) : 15);
      if (gap_pct > 0 && $urandom_range(99, 0) < gap_pct) wait_cycles($urandom_range(4, 1));
    end
  endtask

  // Expected messages per VC, and what the peer charged per (VC, pool)

  typedef logic [127:0] slot_t;
  slot_t exp_q[NV][$];
  int exp_len[NV][$];
  int charged[16];
  int kept[NV];
  bit loose;

  function automatic logic [127:0] header(input logic [1:0] op, input int vc, input bit pool,
                                          input int len, input bit partial);
    logic [127:0] h;
    h = {$urandom(), $urandom(), $urandom(), $urandom()};
    h[1:0] = op;
    h[4:2] = 3'(vc);
    h[5] = pool;
    h[10:6] = 5'(len);
    h[11] = partial;
    return h;
  endfunction

  function automatic logic [127:0] rand_slot();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Queue one slot of the peer's stream and charge it to the message's pair
  function automatic void put(input logic [1:0] kind, input logic [127:0] data, input int vc,
                              input bit pool);
    tx_kind_q.push_back(kind);
    tx_data_q.push_back(data);
    charged[2*vc+int'(pool)]++;
  endfunction

  // Queue an empty slot, which no message owns
  function automatic void put_empty();
    tx_kind_q.push_back(2'd0);
    tx_data_q.push_back(rand_slot());
  endfunction

  // Queue a good message and expect it on its stream
  task automatic good_message(input int vc, input bit pool, input int len, input bit partial);
    logic [127:0] h;
    int nstrb;
    logic [1:0] op;
    op = (len == 0) ? OP_READ : OP_WRITE;
    if (vc >= 4) op = (len == 0) ? OP_WRITE_RSP : OP_READ_RSP;
    nstrb = partial ? (len > 8 ? 2 : 1) : 0;
    h = header(op, vc, pool, len, partial);
    put(SK_HDR, h, vc, pool);
    exp_q[vc].push_back(h);
    for (int k = 0; k < nstrb; k++) begin
      slot_t d = rand_slot();
      put(SK_STRB, d, vc, pool);
      exp_q[vc].push_back(d);
    end
    for (int k = 0; k < len; k++) begin
      slot_t d = rand_slot();
      put(SK_DATA, d, vc, pool);
      exp_q[vc].push_back(d);
    end
    exp_len[vc].push_back(1 + nstrb + len);
    kept[vc] += 1 + nstrb + len;
  endtask

  // Queue a malformed message of the given case: the slots that follow the
  // header, as the peer sent them, are charged to the header's pair
  task automatic bad_message(input int which, input int vc, input bit pool);
    case (which)
      1: begin
        put(SK_HDR, header(OP_READ_RSP, vc, pool, 6, 1'b0), vc, pool);
        repeat (2) put(SK_DATA, rand_slot(), vc, pool);
      end
      2: begin
        put(SK_HDR, header(OP_WRITE, vc, pool, 4, 1'b1), vc, pool);
        repeat (2) put(SK_STRB, rand_slot(), vc, pool);
        repeat (4) put(SK_DATA, rand_slot(), vc, pool);
      end
      3: begin
        put(SK_HDR, header(OP_WRITE, vc, pool, 3, 1'b0), vc, pool);
        put(SK_STRB, rand_slot(), vc, pool);
        repeat (3) put(SK_DATA, rand_slot(), vc, pool);
      end
      4: begin
        put(SK_HDR, header(OP_WRITE, vc, pool, 10, 1'b1), vc, pool);
        put(SK_STRB, rand_slot(), vc, pool);
        repeat (10) put(SK_DATA, rand_slot(), vc, pool);
      end
      5: begin
        put(SK_HDR, header(OP_WRITE, vc, pool, 17, 1'b0), vc, pool);
        repeat ($urandom_range(4, 0)) put(SK_DATA, rand_slot(), vc, pool);
      end
      default: begin
        // A good message, then data slots outside any message
        good_message(vc, pool, $urandom_range(16, 0), 1'b0);
        repeat ($urandom_range(3, 1)) put(SK_DATA, rand_slot(), vc, pool);
      end
    endcase
  endtask

  // Stream monitor: every message on a stream must be the next one expected
  // on its VC. In loose mode (flush or overrun) expected messages may be
  // skipped, but a delivered message must still equal one that was sent.

  slot_t got_q[NV][$];
  int delivered[NV];
  int skipped[NV];
  int protocol_events;
  int flush_cases;
  logic [7:0] held_q;

  task automatic take_message(input int v);
    int n;
    bit found;
    n = got_q[v].size();
    found = 1'b0;
    while (!found && exp_len[v].size() > 0) begin
      bit same;
      same = (exp_len[v][0] == n);
      for (int k = 0; k < n && same; k++) same = (exp_q[v][k] === got_q[v][k]);
      if (same) begin
        found = 1'b1;
      end else if (loose) begin
        skipped[v]++;
      end else begin
        break;
      end
      for (int k = 0; k < exp_len[v][0]; k++) void'(exp_q[v].pop_front());
      void'(exp_len[v].pop_front());
    end
    check(found, $sformatf("VC %0d delivered a %0d-slot message that was not expected next", v, n));
    delivered[v]++;
    got_q[v].delete();
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: %0d cycles", CYCLE_LIMIT);
      $fatal(1);
    end
    if (rst_n) begin
      if (ev_protocol) protocol_events++;

      // A request left waiting in the cycle before a flush
      if (lc_flush && (held_q != 8'd0)) flush_cases++;
      held_q <= cn_req_valid & ~cn_req_ready;
      for (int v = 0; v < NV; v++) begin
        if (sw_rx_valid[v] && sw_rx_ready[v]) begin
          if (sw_rx_sop[v] && got_q[v].size() != 0) begin
            fail($sformatf("VC %0d started a message inside another", v));
            got_q[v].delete();
          end
          for (int k = 0; k < int'(sw_rx_nslots[4*v+:4]); k++)
          got_q[v].push_back(sw_rx_data[1024*v+128*k+:128]);
          if (sw_rx_eop[v]) take_message(v);
        end
      end
    end
  end

  // Link bring-up as seen from the peer

  task automatic bring_up();
    while (!lc_initializing) @(posedge clk);
    wait_cycles(100);
    repeat (3) push_flit(init_flit(1'b0));
    repeat (2) push_flit(init_flit(1'b1));
    while (beat_sof_q.size() > 0) @(posedge clk);
    wait_cycles(10);
    check(lc_up, "link up after the init exchange");
    tx_seq = '0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    beat_sof_q.delete();
    beat_data_q.delete();
    tx_kind_q.delete();
    tx_data_q.delete();
    for (int v = 0; v < NV; v++) begin
      exp_q[v].delete();
      exp_len[v].delete();
      got_q[v].delete();
    end
    for (int i = 0; i < 16; i++) charged[i] = 0;
    for (int v = 0; v < NV; v++) kept[v] = 0;
    wait_cycles(5);
    rst_n = 1'b1;
    bring_up();
  endtask

  // Wait stop_at every stream is idle and every expected message has arrived
  task automatic drain(input int limit);
    int n;
    bit busy;
    n = 0;
    do begin
      @(posedge clk);
      n++;
      busy = (beat_sof_q.size() > 0) || (sw_rx_valid != 8'd0) || (rb_vc_avail != 8'd0);
      for (int v = 0; v < NV; v++) if (!loose && exp_len[v].size() > 0) busy = 1'b1;
    end while (busy && n < limit);
    wait_cycles(200);
    check(!busy, "streams did not drain");
    for (int v = 0; v < NV; v++) begin
      if (!loose)
        check(exp_len[v].size() == 0, $sformatf(
              "VC %0d: %0d expected messages never arrived", v, exp_len[v].size()));
      check(got_q[v].size() == 0, $sformatf("VC %0d: a message was left open", v));
    end
  endtask

  // With every message read and freed, the freed count of each pair equals
  // the slots the peer charged to it, so the sender's view equals the free
  // space exactly
  task automatic check_credit();
    for (int i = 0; i < 16; i++) begin
      int freed;
      freed = int'(u_link.u_credit_ret.cr_freed_q[i]);
      check(freed == (charged[i] % 8192), $sformatf(
            "pair %0d (VC %0d pool %0d): %0d slots freed, %0d charged",
            i,
            i / 2,
            i % 2,
            freed,
            charged[i]
            ));
    end
  endtask

  // One malformed case at every start position, with the VC's tail row
  // holding 0 to 7 slots before it, each followed at once by a good
  // 5-slot message on the same VC
  task automatic test_malformed(input int which);
    int ev0;
    int runs;
    $display("tb_rx_frame: malformed case %0d at every position", which);
    runs = 0;
    for (int fill = 0; fill < 8; fill++) begin
      for (int lead = 0; lead < 15; lead += 2) begin
        int vc;
        bit pool;
        int pad;
        vc   = (fill + lead) % NV;
        pool = 1'((fill + lead / 2) % 2);
        pad  = (fill - kept[vc] % 8 + 8) % 8;
        if (pad > 0) good_message(vc, pool, pad - 1, 1'b0);
        flush_tx(1'b0);
        drain(2000);
        ev0 = protocol_events;
        for (int k = 0; k < lead; k++) good_message((vc + 1 + k) % NV, 1'b0, 0, 1'b0);
        bad_message(which, vc, pool);
        good_message(vc, pool, 4, 1'b0);
        good_message((vc + 3) % NV, 1'b1, 2, 1'b0);
        flush_tx(1'b0);
        drain(2000);
        check(protocol_events - ev0 == 1, $sformatf(
              "case %0d, tail %0d, lead %0d: CNT_PROTOCOL counted %0d, expected 1",
              which,
              fill,
              lead,
              protocol_events - ev0
              ));
        runs++;
      end
    end
    wait_cycles(300);
    check_credit();
    $display("tb_rx_frame: case %0d, %0d runs", which, runs);
  endtask

  // A peer that ignores credit overfills the buffer with VCs 6 and 7
  // stalled, then both streams are released
  task automatic test_overrun();
    int sent6;
    int sent7;
    int ev0;
    $display("tb_rx_frame: overrun of the shared pool, VCs 6 and 7 stalled");
    loose = 1'b1;
    sw_rx_ready = 8'h3f;
    ev0 = protocol_events;
    sent6 = 0;
    sent7 = 0;
    for (int m = 0; m < 499; m++) begin
      if (m % 6 == 5 && sent7 < 88) begin
        good_message(7, 1'b1, 16, 1'b0);
        sent7++;
      end else if (sent6 < 411) begin
        good_message(6, 1'b1, 16, 1'b0);
        sent6++;
      end else begin
        good_message(7, 1'b1, 16, 1'b0);
        sent7++;
      end
    end
    flush_tx(1'b0);
    while (beat_sof_q.size() > 0) @(posedge clk);
    wait_cycles(200);
    sw_rx_ready = 8'hff;
    drain(20000);
    $display("tb_rx_frame: sent %0d and %0d, delivered %0d and %0d, %0d protocol events", sent6,
             sent7, delivered[6], delivered[7], protocol_events - ev0);
    check(
        delivered[6] + delivered[7] + skipped[6] + skipped[7] + exp_len[6].size() +
          exp_len[7].size() == 499,
        "every message accounted for");
    check(delivered[6] + delivered[7] < 499, "all 499 messages delivered from a smaller buffer");
    check(protocol_events - ev0 > 0, "no protocol error counted for the overrun");
    loose = 1'b0;
  endtask

  // Restarts under traffic: nine to seventeen slots per message at half the
  // link rate, every stream ready
  task automatic test_restart(input int reps);
    $display("tb_rx_frame: %0d restarts under traffic", reps);
    loose = 1'b1;
    for (int r = 0; r < reps; r++) begin
      int stop_at;
      stop_at = int'(cycle) + $urandom_range(1600, 800);
      while (int'(cycle) < stop_at) begin
        good_message($urandom_range(NV - 1, 0), 1'b1, $urandom_range(16, 8), 1'b0);
        while (beat_sof_q.size() > 8) @(posedge clk);
        if (tx_kind_q.size() >= 15) send_flit(15);
        wait_cycles(2);
      end
      tx_kind_q.delete();
      tx_data_q.delete();
      @(negedge clk);
      cfg_restart = 1'b1;
      @(negedge clk);
      cfg_restart = 1'b0;
      beat_sof_q.delete();
      beat_data_q.delete();
      bring_up();
    end
    drain(4000);
    loose = 1'b0;
    $display("tb_rx_frame: %0d flushes with a request waiting in the cycle before", flush_cases);
    check(flush_cases > 0, "no flush came after a waiting request");
  endtask

  // Random good and malformed messages on every VC, in ragged flits: every
  // good message arrives intact and every pair's charged slots come back
  task automatic test_malformed_random(input int count);
    int bad;
    int ev0;
    $display("tb_rx_frame: %0d random messages, about one in five malformed", count);
    bad = 0;
    ev0 = protocol_events;
    for (int m = 0; m < count; m++) begin
      int vc;
      bit pool;
      vc   = $urandom_range(NV - 1, 0);
      pool = 1'($urandom_range(1, 0));
      if ($urandom_range(4, 0) == 0) begin
        bad_message($urandom_range(6, 1), vc, pool);
        bad++;
      end else begin
        good_message(vc, pool, $urandom_range(16, 0), ($urandom_range(3, 0) == 0));
      end
      if (tx_kind_q.size() > 60) flush_tx(1'b1);
    end
    // End on a good message so that the last malformed one is closed
    good_message(0, 1'b0, 0, 1'b0);
    flush_tx(1'b1);
    drain(20000);
    wait_cycles(300);
    check_credit();
    $display("tb_rx_frame: %0d malformed messages sent, %0d protocol events", bad,
             protocol_events - ev0);
    check(protocol_events - ev0 > 0 && protocol_events - ev0 <= bad, $sformatf(
          "%0d protocol events for %0d malformed messages", protocol_events - ev0, bad));
  endtask

  // End a session on VC 5 pool 1, restart, and open the new session with a
  // stray data slot ahead of its first header. The stray slot has no header
  // before it in its session, so it is freed to VC 0 pool 0 as after reset,
  // and nothing is freed to the pair of the old session's last message.
  task automatic test_stray_after_restart();
    int ev0;
    $display("tb_rx_frame: stray slot ahead of the first header after a restart");
    good_message(5, 1'b1, 3, 1'b0);
    flush_tx(1'b0);
    drain(2000);

    // Restart the link and start counting the new session's charges
    @(negedge clk);
    cfg_restart = 1'b1;
    @(negedge clk);
    cfg_restart = 1'b0;
    beat_sof_q.delete();
    beat_data_q.delete();
    for (int i = 0; i < 16; i++) charged[i] = 0;
    for (int v = 0; v < NV; v++) kept[v] = 0;
    bring_up();

    // Send the stray slot, then a good message on another pair
    ev0 = protocol_events;
    put(SK_DATA, rand_slot(), 0, 1'b0);
    good_message(2, 1'b0, 2, 1'b0);
    flush_tx(1'b0);
    drain(2000);
    wait_cycles(300);
    check(protocol_events - ev0 == 1, $sformatf(
          "stray slot: CNT_PROTOCOL counted %0d, expected 1", protocol_events - ev0));
    check_credit();
  endtask

  // Fill every tail row to 7 slots, then complete the open message on VC 0
  // in a beat that also completes the rows of the seven other VCs. With two
  // held rows the message is a 10-slot write whose header lands on tail
  // position 7; with three it is a 19-slot partial write.
  task automatic test_held(input int rows, input bit last_row = 1'b0);
    $display("tb_rx_frame: %0d held rows completed beside seven other rows%s", rows,
             last_row ? ", the message's own last row among them" : "");
    for (int v = 0; v < NV; v++) good_message(v, 1'b0, 6, 1'b0);
    flush_tx(1'b0);
    drain(2000);
    for (int r = 0; r < 3; r++) begin
      if (rows == 2) begin
        repeat (13) put_empty();
        good_message(0, 1'b0, 9, 1'b0);
      end else if (last_row) begin
        repeat (6) put_empty();
        good_message(0, 1'b0, 16, 1'b0);
      end else begin
        repeat (4) put_empty();
        good_message(0, 1'b0, 16, 1'b1);
      end
      for (int v = 1; v < NV; v++) good_message(v, 1'b0, 0, 1'b0);
      flush_tx(1'b0);
      drain(2000);
      // Bring every tail back to 7 slots
      for (int v = 0; v < NV; v++) begin
        int pad;
        pad = (7 - kept[v] % 8 + 8) % 8;
        if (pad > 0) good_message(v, 1'b0, pad - 1, 1'b0);
      end
      flush_tx(1'b0);
      drain(2000);
    end
    wait_cycles(300);
    check_credit();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "malformed";
    $display("tb_rx_frame: seed %0d, test %s", seed, test_name);
    cycle = 0;
    checks = 0;
    errors = 0;
    loose = 1'b0;
    gap_pct = 0;
    protocol_events = 0;
    flush_cases = 0;
    held_q = '0;
    cfg_restart = 1'b0;
    sw_rx_ready = 8'hff;
    pcs_rx_data = '0;
    tx_seq = '0;
    for (int v = 0; v < NV; v++) begin
      delivered[v] = 0;
      skipped[v]   = 0;
    end
    reset_all();
    case (test_name)
      "malformed1": test_malformed(1);
      "malformed2": test_malformed(2);
      "malformed3": test_malformed(3);
      "malformed4": test_malformed(4);
      "overrun": test_overrun();
      "restart": test_restart(12);
      "held2": test_held(2);
      "held2_last": test_held(2, 1'b1);
      "malformed_random": test_malformed_random(3000);
      "held3": test_held(3);
      "stray_after_restart": test_stray_after_restart();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    $display("tb_rx_frame: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  end

endmodule
