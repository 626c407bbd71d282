// Link initialization between two sides

module tb_link_ctrl;

  localparam int CYCLE_LIMIT = 400000;
  localparam int MAX_PRINT = 30;
  localparam int RUN_CYCLES = 120000;
  localparam int QUIET = 1024;

  localparam logic [2:0] FT_IDLE = 3'd0;
  localparam logic [2:0] FT_DATA = 3'd1;
  localparam logic [2:0] FT_INIT = 3'd4;

  logic clk;
  logic [1:0] rst_n;
  logic [1:0] pcs_valid;
  logic [1:0] pcs_sof;
  logic [1023:0] pcs_data[2];
  logic [1:0] link_fail;
  logic [1:0] restart;

  logic [1:0] lc_up;
  logic [1:0] lc_initializing;
  logic [1:0] lc_failed;
  logic [1:0] lc_send_init;
  logic [1:0] lc_init_ack;
  logic [1:0] lc_rx_open;
  logic [1:0] lc_flush;
  logic [1:0] ev_peer_reset;
  logic [1:0] rx_flit_good;
  logic [2:0] rx_flit_type[2];
  logic [1:0] rx_flit_linkup;
  logic [1:0] rx_flit_init_ack;
  logic [1:0] pr_ack_valid;
  logic [9:0] pr_ack_seq[2];
  logic [1:0] ru_valid;
  logic [1:0] ru_beat;
  logic [9:0] rx_ack_seq[2];
  logic [1:0] ev_crc;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Two sides, each with its link control and receive checker
  for (genvar side = 0; side < 2; side++) begin : g_side
    logic pr_nak;
    logic rc_valid;
    logic [15:0] rc_mask;
    logic [127:0] rc_cnt;
    logic rc_sync_valid;
    logic [207:0] rc_sync_cnt;
    logic rc_init_valid;
    logic [103:0] rc_init_res;
    logic [12:0] rc_init_shared;
    logic [1023:0] ru_data;
    logic [29:0] ru_kinds;
    logic rx_nak_pending;
    logic ev_seq;

    tbl_link_ctrl u_link_ctrl (
        .clk             (clk),
        .rst_n           (rst_n[side]),
        .rx_flit_good    (rx_flit_good[side]),
        .rx_flit_type    (rx_flit_type[side]),
        .rx_flit_linkup  (rx_flit_linkup[side]),
        .rx_flit_init_ack(rx_flit_init_ack[side]),
        .rp_link_fail    (link_fail[side]),
        .cfg_restart     (restart[side]),
        .cfg_init_quiet  (16'(QUIET)),
        .lc_up           (lc_up[side]),
        .lc_initializing (lc_initializing[side]),
        .lc_failed       (lc_failed[side]),
        .lc_send_init    (lc_send_init[side]),
        .lc_init_ack     (lc_init_ack[side]),
        .lc_rx_open      (lc_rx_open[side]),
        .lc_flush        (lc_flush[side]),
        .ev_peer_reset   (ev_peer_reset[side])
    );

    tbl_rx_check u_rx_check (
        .clk             (clk),
        .rst_n           (rst_n[side]),
        .pcs_rx_valid    (pcs_valid[side]),
        .pcs_rx_sof      (pcs_sof[side]),
        .pcs_rx_data     (pcs_data[side]),
        .lc_rx_open      (lc_rx_open[side]),
        .lc_flush        (lc_flush[side]),
        .rx_flit_good    (rx_flit_good[side]),
        .rx_flit_type    (rx_flit_type[side]),
        .rx_flit_linkup  (rx_flit_linkup[side]),
        .rx_flit_init_ack(rx_flit_init_ack[side]),
        .pr_ack_valid    (pr_ack_valid[side]),
        .pr_ack_seq      (pr_ack_seq[side]),
        .pr_nak          (pr_nak),
        .rc_valid        (rc_valid),
        .rc_mask         (rc_mask),
        .rc_cnt          (rc_cnt),
        .rc_sync_valid   (rc_sync_valid),
        .rc_sync_cnt     (rc_sync_cnt),
        .rc_init_valid   (rc_init_valid),
        .rc_init_res     (rc_init_res),
        .rc_init_shared  (rc_init_shared),
        .ru_valid        (ru_valid[side]),
        .ru_beat         (ru_beat[side]),
        .ru_data         (ru_data),
        .ru_kinds        (ru_kinds),
        .rx_ack_seq      (rx_ack_seq[side]),
        .rx_nak_pending  (rx_nak_pending),
        .cm_nak_sent     (rx_nak_pending),
        .ev_crc          (ev_crc[side]),
        .ev_seq          (ev_seq)
    );
  end

  // Bookkeeping

  int cycle;
  int checks;
  int errors;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_PRINT) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Reference CRC-32, byte by byte
  function automatic logic [31:0] flit_crc(input logic [2047:0] flit);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 256; i++) begin
      c = c ^ {24'd0, (i >= 12 && i < 16) ? 8'h00 : flit[8*i+:8]};
      for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : (c >> 1);
    end
    return ~c;
  endfunction

  // Transmitters and channel. Every side sends one flit per two cycles:
  // init flits while initializing, else data and idle flits with link-up
  // set. The ack field carries the sender's epoch, which grows at each of
  // its flushes, so the receiver's acks tell whose flits it took.

  int latency;
  int corrupt_pct;
  int epoch[2];
  logic [9:0] tx_seq[2];
  bit tx_phase[2];
  logic [1023:0] tx_beat1[2];
  logic chan_sof[2][$];
  logic [1023:0] chan_data[2][$];
  int chan_time[2][$];

  function automatic logic [2047:0] build_flit(input int side);
    logic [2047:0] f;
    f = '0;
    if (lc_send_init[side]) begin
      f[2:0] = FT_INIT;
      f[4]   = lc_init_ack[side];
      for (int v = 0; v < 8; v++) f[128+16*v+:16] = 16'd64;
      f[256+:16] = 16'd7552;
    end else begin
      f[2:0] = ($urandom_range(1, 0) == 1) ? FT_DATA : FT_IDLE;
      f[3]   = 1'b1;
      if (f[2:0] == FT_DATA) begin
        f[17:8] = tx_seq[side];
        tx_seq[side]++;
      end
    end
    f[27:18]  = epoch[side][9:0];
    f[127:96] = flit_crc(f);
    if ($urandom_range(999, 0) < corrupt_pct) f[$urandom_range(2047, 0)] ^= 1'b1;
    return f;
  endfunction

  task automatic transmit(input int side);
    logic [2047:0] f;
    if (!rst_n[side]) begin
      tx_phase[side] = 0;
      return;
    end
    if (!tx_phase[side]) begin
      f = build_flit(side);
      chan_sof[1-side].push_back(1'b1);
      chan_data[1-side].push_back(f[1023:0]);
      chan_time[1-side].push_back(cycle + latency);
      tx_beat1[side] = f[2047:1024];
    end else begin
      chan_sof[1-side].push_back(1'b0);
      chan_data[1-side].push_back(tx_beat1[side]);
      chan_time[1-side].push_back(cycle + latency);
    end
    tx_phase[side] = !tx_phase[side];
  endtask

  task automatic receive(input int side);
    pcs_valid[side] = 1'b0;
    pcs_sof[side]   = 1'b0;
    if (chan_time[side].size() > 0 && chan_time[side][0] <= cycle) begin
      void'(chan_time[side].pop_front());
      pcs_sof[side]   = chan_sof[side].pop_front();
      pcs_data[side]  = chan_data[side].pop_front();
      pcs_valid[side] = rst_n[side];
    end
  endtask

  // Session pairing. Within one session of a side (flush to flush) every
  // accepted ack must come from one epoch of the peer, and that peer epoch
  // must in turn take acks only from this session.

  int session_peer[2][int];
  int ups[2];
  bit up_last[2];

  bit reset_seen[2];

  task automatic observe(input int side);
    int peer_epoch;
    if (!rst_n[side]) begin
      reset_seen[side] = 1'b1;
      return;
    end
    if (lc_flush[side]) begin
      epoch[side]++;
      tx_seq[side] = '0;
    end
    if (lc_up[side] && !up_last[side]) ups[side]++;
    up_last[side] = lc_up[side];
    if (pr_ack_valid[side]) begin
      peer_epoch = int'(pr_ack_seq[side]);
      if (!session_peer[side].exists(epoch[side])) begin
        session_peer[side][epoch[side]] = peer_epoch;
        if (session_peer[1-side].exists(peer_epoch)) begin
          check(session_peer[1-side][peer_epoch] == epoch[side] % 1024, $sformatf(
                "side %0d session %0d takes peer epoch %0d, which took session %0d",
                side,
                epoch[side],
                peer_epoch,
                session_peer[1-side][peer_epoch]
                ));
        end
      end else begin
        check(session_peer[side][epoch[side]] == peer_epoch, $sformatf(
              "side %0d session %0d mixes peer epochs %0d and %0d",
              side,
              epoch[side],
              session_peer[side][epoch[side]],
              peer_epoch
              ));
      end
    end
  endtask

  // Disturbances: reset, restart or failure of one side, then a check that
  // both sides come up again within the bound

  bit [1:0] req_reset;
  bit [1:0] req_fail;
  bit [1:0] req_restart;

  always @(negedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: %0d cycles", CYCLE_LIMIT);
      $display("tb_link_ctrl: %0d checks, %0d errors", checks, errors + 1);
      $fatal(1);
    end
    for (int side = 0; side < 2; side++) observe(side);
    rst_n = ~req_reset;
    link_fail = req_fail;
    restart = req_restart;
    req_fail = '0;
    req_restart = '0;
    for (int side = 0; side < 2; side++) begin
      // The flush that follows a reset ends before it can be observed
      if (rst_n[side] && reset_seen[side]) begin
        reset_seen[side] = 1'b0;
        epoch[side]++;
        tx_seq[side] = '0;
      end
      transmit(side);
      receive(side);
    end
  end

  task automatic disturb(input int side, input int kind);
    @(posedge clk);
    case (kind)
      0: begin
        req_reset[side] = 1'b1;
        repeat ($urandom_range(20, 1)) @(posedge clk);
        req_reset[side] = 1'b0;
      end
      1: req_restart[side] = 1'b1;
      default: req_fail[side] = 1'b1;
    endcase
  endtask

  initial begin
    int seed;
    int bound;
    int gap;
    int events;
    string kind_name[3];
    kind_name = '{"reset", "restart", "failure"};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    latency = $urandom_range(400, 200);
    corrupt_pct = 5;
    $display("tb_link_ctrl: seed %0d, channel latency %0d cycles, quiet %0d cycles", seed, latency,
             QUIET);
    cycle = 0;
    checks = 0;
    errors = 0;
    events = 0;
    epoch = '{0, 0};
    tx_seq = '{0, 0};
    tx_phase = '{0, 0};
    ups = '{0, 0};
    up_last = '{0, 0};
    reset_seen = '{0, 0};
    req_reset = 2'b11;
    req_fail = '0;
    req_restart = '0;
    rst_n = '0;
    link_fail = '0;
    restart = '0;
    pcs_valid = '0;
    pcs_sof = '0;

    // Both sides leave reset a few cycles apart
    repeat (3) @(posedge clk);
    req_reset[0] = 1'b0;
    repeat ($urandom_range(40, 1)) @(posedge clk);
    req_reset[1] = 1'b0;

    // Both sides must come up within the bound after any disturbance
    bound = QUIET + 4 * latency + 200;
    repeat (bound) @(posedge clk);
    check(lc_up == 2'b11, "both sides up after reset");

    while (cycle < RUN_CYCLES) begin
      int side;
      int kind;
      side = $urandom_range(1, 0);
      kind = $urandom_range(2, 0);
      events++;
      $display("tb_link_ctrl: cycle %0d, %s of side %0d", cycle, kind_name[kind], side);
      disturb(side, kind);

      // Sometimes disturb again before the link has settled
      gap = ($urandom_range(3, 0) == 0) ? $urandom_range(2 * latency, 1) : bound;
      repeat (gap) @(posedge clk);
      if (gap >= bound) begin
        check(lc_up == 2'b11, $sformatf(
              "both sides up %0d cycles after the %s", gap, kind_name[kind]));
      end
    end

    $display("tb_link_ctrl: %0d disturbances, side 0 up %0d times, side 1 up %0d times", events,
             ups[0], ups[1]);
    $display("tb_link_ctrl: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  end

endmodule
