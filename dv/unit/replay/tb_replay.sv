// Commit and replay unit testbench

module tb_replay;

  // Test settings
  localparam int TIMEOUT_CYCLES = 300;
  localparam int RETRY_LIMIT = 3;
  localparam int ACK_DELAY = 30;
  localparam int WATCHDOG_CYCLES = 120000;

  // Flit fields as the flit format defines them
  localparam int FT_IDLE = 0;
  localparam int FT_DATA = 1;
  localparam int FT_CREDIT = 2;
  localparam int FT_SYNC = 3;
  localparam int FT_INIT = 4;

  typedef struct packed {
    logic [2:0] ftype;
    logic replay;
    logic linkup;
    logic init_ack;
    logic nak;
    logic [9:0] ack;
    logic [25:0] cu;
    logic [9:0] seq;
    logic [29:0] kinds;
    logic [1919:0] payload;
    int offered;
  } draw_t;

  typedef struct packed {
    int due;
    logic [9:0] ack;
    logic nak;
  } ack_t;

  logic clk = 1'b0;
  logic [15:0] cfg_timeout = 16'(TIMEOUT_CYCLES);
  logic rst_n;

  // Link control model
  logic lc_up = 1'b0;
  logic lc_send_init = 1'b0;
  logic lc_init_ack = 1'b0;
  logic lc_flush = 1'b0;

  // Packer model
  logic pk_flit_valid = 1'b0;
  wire pk_flit_ready;
  logic [2047:0] pk_flit_data = '0;
  logic [29:0] pk_flit_kinds = '0;

  // Credit return model
  logic [25:0] cr_slot0_cu = '0;
  logic cr_credit_due = 1'b0;
  logic [127:0] cr_credit_payload = '0;
  logic cr_sync_due = 1'b0;
  logic [207:0] cr_sync_cnt = '0;

  // Receive side model
  logic [9:0] rx_ack_seq = '0;
  logic rx_nak_pending = 1'b0;
  logic pr_ack_valid = 1'b0;
  logic [9:0] pr_ack_seq = '0;
  logic pr_nak = 1'b0;

  // PCS model
  logic pcs_tx_ready = 1'b0;
  wire pcs_tx_valid;
  wire pcs_tx_sof;
  wire [1023:0] pcs_tx_data;

  wire cm_draw_valid;
  wire [2:0] cm_draw_type;
  wire cm_nak_sent;
  wire cm_replay_take;
  wire cm_store_valid;
  wire cm_store_beat;
  wire [1023:0] cm_store_data;
  wire rp_replay_valid;
  wire [2047:0] rp_replay_data;
  wire [9:0] rp_replay_seq;
  wire rp_replay_active;
  wire [9:0] rp_next_seq;
  wire rp_space;
  wire ev_replay;
  wire ev_timeout;
  wire rp_link_fail;

  tbl_tx_commit u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .lc_up            (lc_up),
      .lc_send_init     (lc_send_init),
      .lc_init_ack      (lc_init_ack),
      .lc_flush         (lc_flush),
      .pk_flit_valid    (pk_flit_valid),
      .pk_flit_ready    (pk_flit_ready),
      .pk_flit_data     (pk_flit_data),
      .pk_flit_kinds    (pk_flit_kinds),
      .rp_replay_valid  (rp_replay_valid),
      .rp_replay_data   (rp_replay_data),
      .rp_replay_seq    (rp_replay_seq),
      .rp_replay_active (rp_replay_active),
      .cm_replay_take   (cm_replay_take),
      .rp_next_seq      (rp_next_seq),
      .rp_space         (rp_space),
      .cm_store_valid   (cm_store_valid),
      .cm_store_beat    (cm_store_beat),
      .cm_store_data    (cm_store_data),
      .cr_slot0_cu      (cr_slot0_cu),
      .cr_credit_due    (cr_credit_due),
      .cr_credit_payload(cr_credit_payload),
      .cr_sync_due      (cr_sync_due),
      .cr_sync_cnt      (cr_sync_cnt),
      .cm_draw_valid    (cm_draw_valid),
      .cm_draw_type     (cm_draw_type),
      .rx_ack_seq       (rx_ack_seq),
      .rx_nak_pending   (rx_nak_pending),
      .cm_nak_sent      (cm_nak_sent),
      .pcs_tx_valid     (pcs_tx_valid),
      .pcs_tx_ready     (pcs_tx_ready),
      .pcs_tx_sof       (pcs_tx_sof),
      .pcs_tx_data      (pcs_tx_data)
  );

  tbl_replay u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .lc_up             (lc_up),
      .lc_flush          (lc_flush),
      .cfg_replay_timeout(cfg_timeout),
      .cfg_retry_limit   (8'(RETRY_LIMIT)),
      .cm_store_valid    (cm_store_valid),
      .cm_store_beat     (cm_store_beat),
      .cm_store_data     (cm_store_data),
      .rp_next_seq       (rp_next_seq),
      .rp_space          (rp_space),
      .pr_ack_valid      (pr_ack_valid),
      .pr_ack_seq        (pr_ack_seq),
      .pr_nak            (pr_nak),
      .rp_replay_valid   (rp_replay_valid),
      .rp_replay_data    (rp_replay_data),
      .rp_replay_seq     (rp_replay_seq),
      .rp_replay_active  (rp_replay_active),
      .cm_replay_take    (cm_replay_take),
      .ev_replay         (ev_replay),
      .ev_timeout        (ev_timeout),
      .rp_link_fail      (rp_link_fail)
  );

  always #5 clk = ~clk;

  // Scoreboard state
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int seed = 1;
  bit trace = 1'b0;

  draw_t draw_q[$];
  logic [1949:0] deliver_q[$];
  ack_t ack_q[$];
  logic [1949:0] ref_by_seq[1024];

  logic [9:0] tb_next = '0;
  logic [9:0] tb_oldest = '0;

  // Peer state
  logic peer_open = 1'b0;
  logic [9:0] peer_expected = '0;
  logic peer_nak_sent = 1'b0;
  logic peer_beat1 = 1'b0;
  logic [1023:0] peer_beat0 = '0;
  logic peer_first = 1'b1;
  int peer_flits = 0;
  int peer_beat0_cycle = 0;
  int pk_offered = 0;
  int latency_min = 1000000;
  int latency_max = 0;
  int delivered = 0;
  int replayed_rx = 0;

  // Knobs of the running phase
  int p_packer = 0;
  int p_ready = 100;
  int p_corrupt = 0;
  int p_credit = 0;
  int p_sync = 0;
  int p_nak = 0;
  bit drop_acks = 1'b0;
  int corrupt_replay_nth = 0;
  bit corrupt_first_data = 1'b0;

  // Event counts
  int n_timeout = 0;
  int n_replay = 0;
  int n_replay_in_replay = 0;
  int n_link_fail = 0;
  int timeouts_since_progress = 0;
  int last_progress = 0;
  int last_replay_start = 0;
  int last_empty = 0;
  int n_type[5];
  int n_full = 0;
  int n_direct_acks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // CRC-32 with a byte table, independent of the RTL bit loop
  logic [31:0] crc_table[256];
  initial begin
    for (int n = 0; n < 256; n++) begin
      logic [31:0] c;
      c = 32'(n);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      crc_table[n] = c;
    end
  end

  function automatic logic [31:0] flit_crc(input logic [2047:0] flit);
    logic [31:0] c;
    logic [ 7:0] b;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 256; i++) begin
      b = (i >= 12 && i < 16) ? 8'h00 : flit[8*i+:8];
      c = crc_table[(c[7:0]^b)] ^ (c >> 8);
    end
    return ~c;
  endfunction

  function automatic logic [9:0] mod_diff(input logic [9:0] a, input logic [9:0] b);
    return a - b;
  endfunction

  function automatic logic [2047:0] random_bits2048();
    logic [2047:0] r;
    for (int i = 0; i < 64; i++) r[32*i+:32] = $urandom;
    return r;
  endfunction

  // Expected control payloads
  function automatic logic [1919:0] init_payload();
    logic [1919:0] p;
    p = '0;
    for (int v = 0; v < 8; v++) p[16*v+:16] = 16'd64;
    p[128+:16] = 16'd7552;
    return p;
  endfunction

  function automatic logic [1919:0] sync_payload(input logic [207:0] cnt);
    logic [1919:0] p;
    p = '0;
    for (int i = 0; i < 16; i++) p[16*i+:16] = {3'b000, cnt[13*i+:13]};
    return p;
  endfunction

  // Packer model holds each flit until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_flit_valid <= 1'b0;
    end else begin
      if (!pk_flit_valid || pk_flit_ready) begin
        if (($urandom % 100) < p_packer) begin
          logic [2047:0] r;
          r = random_bits2048();
          r[127:0] = '0;
          pk_flit_valid <= 1'b1;
          pk_offered <= cycle + 1;
          pk_flit_data <= r;
          pk_flit_kinds <= 30'($urandom);
        end else begin
          pk_flit_valid <= 1'b0;
        end
      end
    end
  end

  // Credit return model, registered and updated after each draw
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_slot0_cu   <= '0;
      cr_credit_due <= 1'b0;
      cr_sync_due   <= 1'b0;
    end else if (cm_draw_valid || ($urandom % 8) == 0) begin
      cr_slot0_cu <= 26'($urandom);
      cr_credit_payload <= {$urandom, $urandom, $urandom, $urandom};
      cr_credit_due <= ($urandom % 100) < p_credit;
      cr_sync_due <= ($urandom % 100) < p_sync;
      for (int i = 0; i < 7; i++) cr_sync_cnt[32*i+:32] <= $urandom;
    end
  end

  // Receive side model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ack_seq <= '0;
      rx_nak_pending <= 1'b0;
    end else begin
      if (($urandom % 4) == 0) rx_ack_seq <= rx_ack_seq + 10'd1;
      if (cm_nak_sent) rx_nak_pending <= 1'b0;
      else if (($urandom % 100) < p_nak) rx_nak_pending <= 1'b1;
    end
  end

  // PCS ready
  always @(posedge clk) begin
    pcs_tx_ready <= ($urandom % 100) < p_ready;
  end

  // Predict the choice and record what the commit drew
  task automatic check_draw(output bit took_data);
    draw_t d;
    int want;
    bit want_replay;
    took_data = 1'b0;
    if (!cm_draw_valid) return;
    d = '0;
    want_replay = 1'b0;
    if (lc_send_init) want = FT_INIT;
    else if (rp_replay_valid) begin
      want = FT_DATA;
      want_replay = 1'b1;
    end else if (cr_sync_due) want = FT_SYNC;
    else if (cr_credit_due) want = FT_CREDIT;
    else if (pk_flit_valid && rp_space && !rp_replay_active) want = FT_DATA;
    else want = FT_IDLE;
    check(cm_draw_type == 3'(want), $sformatf("draw type %0d, expected %0d", cm_draw_type, want));
    check(cm_replay_take == want_replay, "replay take does not match the choice");
    check(rp_space == (mod_diff(tb_next, tb_oldest) < 10'd512),
          "rp_space disagrees with the model");
    check(rp_next_seq == tb_next, $sformatf("rp_next_seq %0d, model %0d", rp_next_seq, tb_next));
    if (want == FT_DATA && !want_replay)
      check(!rp_replay_active, "new data committed during a replay");

    d.ftype = 3'(want);
    d.replay = want_replay;
    d.linkup = lc_up;
    d.init_ack = (want == FT_INIT) && lc_init_ack;
    if (want == FT_DATA || want == FT_IDLE || want == FT_CREDIT) begin
      d.nak = rx_nak_pending;
      d.ack = rx_ack_seq;
    end
    check(cm_nak_sent == d.nak, "cm_nak_sent does not match the NAK bit");
    if (want == FT_DATA || want == FT_IDLE) d.cu = cr_slot0_cu;
    case (want)
      FT_INIT:   d.payload = init_payload();
      FT_SYNC:   d.payload = sync_payload(cr_sync_cnt);
      FT_CREDIT: d.payload = {1792'b0, cr_credit_payload};
      default:   d.payload = '0;
    endcase
    if (want == FT_DATA && want_replay) begin
      check(mod_diff(rp_replay_seq, tb_oldest) < mod_diff(tb_next, tb_oldest), $sformatf(
            "replayed seq %0d outside [%0d, %0d)", rp_replay_seq, tb_oldest, tb_next));
      d.seq = rp_replay_seq;
      {d.kinds, d.payload} = ref_by_seq[rp_replay_seq];
    end else if (want == FT_DATA) begin
      d.seq = tb_next;
      d.kinds = pk_flit_kinds;
      d.payload = pk_flit_data[2047:128];
      d.offered = pk_offered;
      ref_by_seq[tb_next] = {pk_flit_kinds, pk_flit_data[2047:128]};
      deliver_q.push_back({pk_flit_kinds, pk_flit_data[2047:128]});
      took_data = 1'b1;
    end
    n_type[want]++;
    draw_q.push_back(d);
  endtask

  // Apply an ack as the window rule says, in the cycle the engine samples it
  task automatic model_ack();
    if (!pr_ack_valid) return;
    if (mod_diff(pr_ack_seq, tb_oldest) <= mod_diff(tb_next, tb_oldest)) begin
      if (pr_ack_seq != tb_oldest) begin
        last_progress = cycle;
        timeouts_since_progress = 0;
      end
      tb_oldest = pr_ack_seq;
    end
  endtask

  // Peer receiver
  task automatic send_ack(input logic nak);
    ack_t a;
    if (drop_acks) return;
    a.due = cycle + ACK_DELAY;
    a.ack = peer_expected;
    a.nak = nak;
    ack_q.push_back(a);
  endtask

  task automatic peer_receive();
    logic [2047:0] f;
    draw_t d;
    logic [127:0] s0;
    bit corrupt;
    if (!(pcs_tx_valid && pcs_tx_ready)) return;
    if (!peer_beat1) begin
      check(pcs_tx_sof, "beat 0 without start of flit");
      peer_beat0 = pcs_tx_data;
      peer_beat0_cycle = cycle;
      peer_beat1 = 1'b1;
      return;
    end
    check(!pcs_tx_sof, "start of flit on beat 1");
    peer_beat1 = 1'b0;
    f = {pcs_tx_data, peer_beat0};
    s0 = f[127:0];
    peer_flits++;
    check(s0[127:96] == flit_crc(f), $sformatf("CRC %08x, expected %08x", s0[127:96], flit_crc(f)));
    check(draw_q.size() > 0, "flit sent that was never drawn");
    if (draw_q.size() == 0) return;
    d = draw_q.pop_front();
    if (d.ftype == 3'(FT_DATA) && !d.replay) begin
      latency_min = (peer_beat0_cycle - d.offered < latency_min) ? peer_beat0_cycle - d.offered :
          latency_min;
      latency_max = (peer_beat0_cycle - d.offered > latency_max) ? peer_beat0_cycle - d.offered :
          latency_max;
    end
    if (peer_first) begin
      check(d.ftype == 3'(FT_INIT), "first flit after reset is not an init flit");
      peer_first = 1'b0;
    end
    check(s0[2:0] == d.ftype, $sformatf("type %0d, expected %0d", s0[2:0], d.ftype));
    check(s0[3] == d.linkup, "link-up bit");
    check(s0[4] == d.init_ack, "init-ack bit");
    check(s0[5] == d.nak, "NAK bit");
    check(s0[7:6] == 2'b00 && s0[31:28] == 4'h0 && s0[63:58] == '0 && s0[95:94] == '0,
          "reserved slot 0 bits");
    check(s0[17:8] == d.seq, $sformatf("seq %0d, expected %0d", s0[17:8], d.seq));
    check(s0[27:18] == d.ack, $sformatf("ack %0d, expected %0d", s0[27:18], d.ack));
    check(s0[57:32] == d.cu, "credit fields");
    check(s0[93:64] == d.kinds, "slot kinds");
    check(f[2047:128] == d.payload, $sformatf("payload of type %0d seq %0d", d.ftype, d.seq));

    // Inject loss as the peer's CRC check would see it
    corrupt = (($urandom % 1000) < p_corrupt);
    if (d.ftype == 3'(FT_DATA) && corrupt_first_data) begin
      corrupt = 1'b1;
      corrupt_first_data = 1'b0;
    end
    if (d.ftype == 3'(FT_DATA) && d.replay) begin
      replayed_rx++;
      if (corrupt_replay_nth > 0) begin
        corrupt_replay_nth--;
        if (corrupt_replay_nth == 0) corrupt = 1'b1;
      end
    end
    if (trace)
      $display(
          "tb_replay: %0d rx type %0d seq %0d replay %0d corrupt %0d expected %0d",
          cycle,
          d.ftype,
          s0[17:8],
          d.replay,
          corrupt,
          peer_expected
      );
    if (corrupt) return;

    if (d.ftype == 3'(FT_INIT)) begin
      peer_open = 1'b1;
      peer_expected = '0;
      peer_nak_sent = 1'b0;
    end else if (peer_open && d.ftype == 3'(FT_DATA)) begin
      if (s0[17:8] == peer_expected) begin
        logic [1949:0] exp_flit;
        check(deliver_q.size() > 0, "data flit delivered that was never sent");
        if (deliver_q.size() > 0) begin
          exp_flit = deliver_q.pop_front();
          check({s0[93:64], f[2047:128]} == exp_flit, $sformatf(
                "delivered flit %0d differs from the packer's", delivered));
        end
        delivered++;
        peer_expected = peer_expected + 10'd1;
        peer_nak_sent = 1'b0;
        send_ack(1'b0);
      end else if (mod_diff(peer_expected, s0[17:8]) <= 10'd512) begin
        send_ack(1'b0);
      end else begin
        send_ack(!peer_nak_sent);
        peer_nak_sent = 1'b1;
      end
    end else if (peer_open && d.ftype != 3'(FT_SYNC)) begin
      send_ack(1'b0);
    end
  endtask

  // Check the replay events
  // Replay state of the previous cycle, to tell a restart from a first start
  bit active_before = 1'b0;
  bit active_now = 1'b0;

  task automatic watch_events();
    int since;
    active_before = active_now;
    active_now = rp_replay_active;
    if (tb_next == tb_oldest) last_empty = cycle;
    if (!rp_space) n_full++;
    if (ev_timeout) begin
      n_timeout++;
      timeouts_since_progress++;
      since = cycle - 1;
      check(
          last_progress < since - int'(cfg_timeout) &&
            last_replay_start < since - int'(cfg_timeout) && last_empty < since - int'(cfg_timeout),
          $sformatf(
          "timeout before the replay timeout elapsed (progress %0d, replay %0d, empty %0d)",
          last_progress,
          last_replay_start,
          last_empty
          ));
    end
    if (ev_replay) begin
      n_replay++;
      if (active_before) n_replay_in_replay++;
      if (trace) $display("tb_replay: %0d replay start, active before %0d", cycle, active_before);
      last_replay_start = cycle - 1;
    end
    if (rp_link_fail) begin
      n_link_fail++;
      check(timeouts_since_progress == RETRY_LIMIT, $sformatf(
            "link failure after %0d timeouts", timeouts_since_progress));
    end
  endtask

  // Spacing of replayed flits within one replay
  bit rate_watch = 1'b0;
  int take_last = -1;
  int take_gap_max = 0;
  int take_gaps = 0;

  always @(posedge clk) begin
    if (!rate_watch || !rst_n || ev_replay || !rp_replay_active) begin
      take_last <= -1;
    end else if (cm_replay_take) begin
      if (take_last >= 0) begin
        take_gaps <= take_gaps + 1;
        if (cycle - take_last > take_gap_max) take_gap_max <= cycle - take_last;
      end
      take_last <= cycle;
    end
  end

  task automatic clear_models(input bit keep_draws);
    if (!keep_draws) begin
      draw_q.delete();
      peer_beat1 = 1'b0;
      peer_first = 1'b1;
    end
    deliver_q.delete();
    ack_q.delete();
    tb_next = '0;
    tb_oldest = '0;
    peer_open = 1'b0;
    peer_expected = '0;
    peer_nak_sent = 1'b0;
    timeouts_since_progress = 0;
    last_progress = cycle;
  endtask

  // Scoreboard, in a fixed order within each cycle
  always @(posedge clk) begin
    bit took_data;
    cycle <= cycle + 1;
    if (!rst_n) begin
      check(
          !pcs_tx_valid && !pk_flit_ready && !cm_draw_valid && !cm_store_valid &&
            !cm_replay_take && !rp_link_fail,
          "a transfer offered while in reset");
      clear_models(1'b0);
    end else begin
      check_draw(took_data);
      if (lc_flush) clear_models(1'b1);
      else model_ack();
      peer_receive();
      watch_events();
      if (took_data) tb_next = tb_next + 10'd1;
    end
  end

  // Deliver acks after the return delay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_ack_valid <= 1'b0;
      pr_nak <= 1'b0;
    end else begin
      pr_ack_valid <= 1'b0;
      pr_nak <= 1'b0;
      if (ack_q.size() > 0 && ack_q[0].due <= cycle) begin
        ack_t a;
        a = ack_q.pop_front();
        pr_ack_valid <= 1'b1;
        pr_ack_seq <= a.ack;
        pr_nak <= a.nak;
      end
    end
  end

  // Sequencing helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic bring_up();
    lc_send_init <= 1'b1;
    lc_up <= 1'b0;
    lc_init_ack <= 1'b0;
    wait_cycles(20);
    lc_init_ack <= 1'b1;
    wait_cycles(20);
    lc_send_init <= 1'b0;
    lc_init_ack <= 1'b0;
    lc_up <= 1'b1;
    last_progress = cycle;
  endtask

  // Flush in the cycle after a new data flit is committed, to cut its store in half
  task automatic flush_link();
    int limit;
    limit = cycle + 400;
    @(posedge clk);
    while (!(pk_flit_valid && pk_flit_ready) && cycle < limit) @(posedge clk);
    check(pk_flit_valid && pk_flit_ready, "no data flit committed before the flush");
    lc_flush <= 1'b1;
    lc_up <= 1'b0;
    lc_send_init <= 1'b1;
    @(posedge clk);
    lc_flush <= 1'b0;
  endtask

  task automatic drain(input string phase);
    int limit;
    p_packer = 0;
    limit = cycle + 20000;
    while ((deliver_q.size() > 0 || tb_oldest != tb_next || rp_replay_active) && cycle < limit)
      @(posedge clk);
    check(deliver_q.size() == 0, $sformatf("%s: %0d flits never delivered", phase, deliver_q.size()
          ));
    check(tb_oldest == tb_next, $sformatf("%s: flits never acked", phase));
    $display("tb_replay: %s drained at cycle %0d, %0d delivered, %0d replays, %0d timeouts", phase,
             cycle, delivered, n_replay, n_timeout);
  endtask

  // Test sequence
  initial begin
    int t;
    int r;
    bit held;
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_replay: seed %0d", seed);
    check(flit_crc('0) == 32'h0D96_8558, "testbench CRC of 256 zero bytes");

    // Reset, then init flits first
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    p_ready = 100;
    lc_send_init = 1'b1;
    wait_cycles(5);
    @(negedge clk) rst_n = 1'b1;
    $display("tb_replay: reset released, bringing the link up");
    p_packer = 60;
    bring_up();

    // Corrupt the first data flit, so the acks of 0 must free nothing
    $display("tb_replay: first data flit lost");
    corrupt_first_data = 1'b1;
    p_packer = 80;
    wait_cycles(400);
    check(n_replay >= 1, "no replay after the first data flit was lost");
    drain("first flit lost");
    check(n_timeout == 0, "a timeout where a NAK should have started the replay");

    // Random traffic with backpressure, losses and due control flits
    $display("tb_replay: random traffic");
    p_packer = 70;
    p_ready = 60;
    p_corrupt = 5;
    p_credit = 10;
    p_sync = 3;
    p_nak = 2;
    wait_cycles(3000);
    p_corrupt = 0;
    drain("random traffic");
    check(n_timeout == 0, "a timeout in random traffic with every NAK delivered");

    // Acks out of the window are ignored
    $display("tb_replay: acks outside the window");
    p_packer = 90;
    p_ready  = 100;
    wait_cycles(50);
    @(posedge clk);
    begin
      ack_t a;
      a.due = cycle + 1;
      a.ack = tb_next + 10'd100;
      a.nak = 1'b1;
      ack_q.push_front(a);
    end
    wait_cycles(4);
    begin
      ack_t a;
      a.due = cycle + 1;
      a.ack = tb_oldest - 10'd3;
      a.nak = 1'b1;
      ack_q.push_front(a);
    end
    wait_cycles(200);
    drain("acks outside the window");

    // A full replay buffer holds new data
    $display("tb_replay: full replay buffer");
    cfg_timeout = 16'd4000;
    p_packer = 100;
    p_ready = 100;
    drop_acks = 1'b1;
    wait_cycles(1300);
    check(n_full > 0, "the replay buffer never filled");

    // Lower the timeout below the running count
    t = n_timeout;
    cfg_timeout = 16'(TIMEOUT_CYCLES);
    wait_cycles(20);
    check(n_timeout == t + 1, "no timeout at once after the timeout was lowered");
    drop_acks = 1'b0;
    drain("full replay buffer");

    // Lost acks end in a timeout and a replay from the oldest, and the acks that
    // return during it skip the flits the peer already holds
    $display("tb_replay: lost acks");
    t = n_timeout;
    p_packer = 80;
    p_ready = 80;
    wait_cycles(100);
    drop_acks = 1'b1;
    wait_cycles(200);
    corrupt_first_data = 1'b1;
    r = cycle;
    while (n_timeout == t && cycle < r + 2 * TIMEOUT_CYCLES) @(posedge clk);
    check(n_timeout > t, "no timeout while acks were lost");

    // An ack equal to the read pointer frees the flit waiting in the prefetch, with the PCS
    // stalled so that the commit cannot take it first
    p_ready = 0;
    wait_cycles(10);
    r = cycle;
    while (!rp_replay_valid && cycle < r + 100) @(posedge clk);
    check(rp_replay_valid, "no replayed flit waiting after the timeout");
    held = rp_replay_valid &&
        (mod_diff(rp_replay_seq + 10'd1, tb_oldest) <= mod_diff(peer_expected, tb_oldest));
    if (held) begin
      ack_t a;
      logic [9:0] freed;
      freed = rp_replay_seq;
      a.due = cycle;
      a.ack = rp_replay_seq + 10'd1;
      a.nak = 1'b0;
      ack_q.push_front(a);
      n_direct_acks++;
      wait_cycles(3);
      repeat (10) begin
        @(posedge clk);
        check(!(rp_replay_valid && rp_replay_seq == freed), "an acked flit is still offered");
      end
    end
    wait_cycles(20);
    p_ready = 80;
    wait_cycles(100);
    drop_acks = 1'b0;
    drain("lost acks");

    // A NAK during a replay restarts it, with the replay slowed by backpressure
    $display("tb_replay: NAK during a replay");
    t = n_replay_in_replay;
    p_packer = 100;
    p_ready = 100;
    wait_cycles(200);
    corrupt_replay_nth = 2;
    corrupt_first_data = 1'b1;
    r = n_replay;
    while (n_replay == r) @(posedge clk);
    p_ready = 10;
    wait_cycles(800);
    check(n_replay_in_replay > t, "no replay restarted during a replay");
    p_ready = 100;
    drain("NAK during replay");

    // Retry limit ends in a link failure
    $display("tb_replay: retry limit");
    p_packer = 50;
    wait_cycles(100);
    drop_acks = 1'b1;
    t = cycle;
    while (n_link_fail == 0 && cycle < t + (RETRY_LIMIT + 2) * (TIMEOUT_CYCLES + 50))
    @(posedge clk);
    check(n_link_fail == 1, "no link failure at the retry limit");
    drop_acks = 1'b0;
    flush_link();
    bring_up();
    p_packer = 70;
    wait_cycles(800);
    drain("after link failure");

    // Reset under traffic, released on either cycle parity
    for (r = 0; r < 2; r++) begin
      $display("tb_replay: reset under traffic %0d", r);
      p_packer = 80;
      p_ready  = 70;
      wait_cycles(200 + r + ($urandom % 7));
      #2 rst_n = 1'b0;
      lc_send_init = 1'b1;
      lc_up = 1'b0;
      lc_init_ack = 1'b0;
      wait_cycles(3 + r);
      @(negedge clk) rst_n = 1'b1;
      bring_up();
      wait_cycles(600);
      drain("reset under traffic");
    end

    // Backpressure while credit and sync flits are due
    $display("tb_replay: control flits under backpressure");
    p_packer = 60;
    p_ready = 30;
    p_credit = 40;
    p_sync = 20;
    p_nak = 10;
    p_corrupt = 10;
    wait_cycles(2000);
    p_corrupt = 0;
    drain("control flits");

    // A replay at full PCS rate sends one replayed flit every two cycles
    $display("tb_replay: replay rate");
    p_packer = 100;
    p_ready = 100;
    p_credit = 0;
    p_sync = 0;
    p_nak = 0;
    wait_cycles(100);
    rate_watch = 1'b1;
    corrupt_first_data = 1'b1;
    r = n_replay;
    t = cycle;
    while (n_replay == r && cycle < t + 400) @(posedge clk);
    wait_cycles(300);
    rate_watch = 1'b0;
    check(take_gaps >= 10 && take_gap_max == 2, $sformatf(
          "replayed flits %0d gaps, widest %0d cycles, expected every 2 cycles",
          take_gaps,
          take_gap_max
          ));
    $display("tb_replay: %0d replayed flits back to back, widest gap %0d cycles", take_gaps + 1,
             take_gap_max);
    drain("replay rate");

    check(
        n_type[FT_IDLE] > 0 && n_type[FT_DATA] > 0 && n_type[FT_CREDIT] > 0 &&
              n_type[FT_SYNC] > 0 && n_type[FT_INIT] > 0,
        "some flit type never sent");
    check(n_direct_acks > 0, "the ack at the read pointer was never injected");
    $display("tb_replay: %0d flits received, %0d of them replayed, %0d delivered", peer_flits,
             replayed_rx, delivered);
    $display("tb_replay: packer valid to first PCS beat, %0d to %0d cycles", latency_min,
             latency_max);
    $display("tb_replay: flits idle %0d data %0d credit %0d sync %0d init %0d", n_type[FT_IDLE],
             n_type[FT_DATA], n_type[FT_CREDIT], n_type[FT_SYNC], n_type[FT_INIT]);
    errors += u_commit.u_chk.failures + u_replay.u_chk.failures;
    $display("tb_replay: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_replay: watchdog at cycle %0d", cycle);
      $display("tb_replay: %0d checks, %0d errors", checks, errors + 1);
      $fatal(1);
    end
  end

endmodule
