// Credit return and tracker unit testbench

module tb_credit;

  localparam int NIDX = 16;
  localparam int NVC = 8;
  localparam int MOD = 8192;
  localparam int RES = 64;
  localparam int SHARED = 7552;
  localparam int LATENCY = 40;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int HIST = 8;

  typedef struct {
    int due;
    bit is_sync;
    int delta[NIDX];
    int value[NIDX];
  } item_t;

  typedef struct {
    int pool;
    int size;
  } msg_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Drive receiver side ports
  logic lc_flush = 1'b0;
  logic [1:0] cn_free_valid = '0;
  logic [5:0] cn_free_vc = '0;
  logic [1:0] cn_free_pool = '0;
  logic [9:0] cn_free_cnt = '0;
  logic [7:0] cfg_credit_thresh = 8'd16;
  logic [7:0] cfg_credit_timer = 8'd32;
  logic [15:0] cfg_sync_interval = 16'd512;
  logic cm_draw_valid = 1'b0;
  logic [2:0] cm_draw_type = '0;
  wire [25:0] cr_slot0_cu;
  wire cr_credit_due;
  wire [127:0] cr_credit_payload;
  wire cr_sync_due;
  wire [207:0] cr_sync_cnt;

  // Drive sender side ports
  logic rc_valid = 1'b0;
  logic [15:0] rc_mask = '0;
  logic [127:0] rc_cnt = '0;
  logic rc_sync_valid = 1'b0;
  logic [207:0] rc_sync_cnt = '0;
  logic rc_init_valid = 1'b0;
  logic [103:0] rc_init_res = '0;
  logic [12:0] rc_init_shared = '0;
  logic [1:0] pk_debit_valid = '0;
  logic [5:0] pk_debit_vc = '0;
  logic [1:0] pk_debit_pool = '0;
  logic [9:0] pk_debit_cnt = '0;
  wire [103:0] trk_res_avail;
  wire [103:0] trk_sh_used;
  wire [12:0] trk_sh_avail;
  wire ev_sync;

  tbl_credit_ret #(
      .NCONS(2)
  ) u_ret (
      .clk              (clk),
      .rst_n            (rst_n),
      .lc_flush         (lc_flush),
      .cn_free_valid    (cn_free_valid),
      .cn_free_vc       (cn_free_vc),
      .cn_free_pool     (cn_free_pool),
      .cn_free_cnt      (cn_free_cnt),
      .cfg_credit_thresh(cfg_credit_thresh),
      .cfg_credit_timer (cfg_credit_timer),
      .cfg_sync_interval(cfg_sync_interval),
      .cm_draw_valid    (cm_draw_valid),
      .cm_draw_type     (cm_draw_type),
      .cr_slot0_cu      (cr_slot0_cu),
      .cr_credit_due    (cr_credit_due),
      .cr_credit_payload(cr_credit_payload),
      .cr_sync_due      (cr_sync_due),
      .cr_sync_cnt      (cr_sync_cnt)
  );

  tbl_credit_trk u_trk (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (lc_flush),
      .rc_valid      (rc_valid),
      .rc_mask       (rc_mask),
      .rc_cnt        (rc_cnt),
      .rc_sync_valid (rc_sync_valid),
      .rc_sync_cnt   (rc_sync_cnt),
      .rc_init_valid (rc_init_valid),
      .rc_init_res   (rc_init_res),
      .rc_init_shared(rc_init_shared),
      .pk_debit_valid(pk_debit_valid),
      .pk_debit_vc   (pk_debit_vc),
      .pk_debit_pool (pk_debit_pool),
      .pk_debit_cnt  (pk_debit_cnt),
      .trk_res_avail (trk_res_avail),
      .trk_sh_used   (trk_sh_used),
      .trk_sh_avail  (trk_sh_avail),
      .ev_sync       (ev_sync)
  );

  // Set up scenarios
  int seed = 1;
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  bit running = 1'b0;
  int send_pct = 0;
  int free_pct = 0;
  int max_size = 19;
  bit [NVC-1:0] send_vcs = '1;
  bit [NVC-1:0] stall_vcs = '0;
  int loss_permille = 0;
  int drop_burst = 0;
  bit sync_after_credit = 1'b0;
  bit force_sync = 1'b0;
  int cap[NVC];

  // Keep reference state
  int consumed[NIDX];
  int freed[NIDX];
  int reported[NIDX];
  int returned[NIDX];
  int ret_hist[HIST][NIDX];
  int freed_hist[HIST][NIDX];
  bit reject_hist[HIST];
  msg_t rx_fifo[NVC][$];
  item_t chan[$];
  int last_draw = -10;
  bit next_sync = 1'b0;

  // Collect measurements
  int draws = 0;
  int credit_draws = 0;
  int sync_draws = 0;
  int syncs_applied = 0;
  int ev_sync_seen = 0;
  int max_outstanding = 0;
  int sent_total[NVC];
  int watch_idx = -1;
  int watch_cycle = 0;
  int watch_latency = -1;

  function automatic int wrap(int value);
    return ((value % MOD) + MOD) % MOD;
  endfunction

  function automatic int pool_size(int idx);
    return (idx % 2 == 0) ? RES : SHARED;
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_credit: cycle %0d: %s", cycle, what);
    end
  endtask

  // Sender view of the returned count, from the tracker outputs
  function automatic int view_returned(int idx);
    int outstanding;
    if (idx % 2 == 0) outstanding = RES - int'(trk_res_avail[13*(idx/2)+:13]);
    else outstanding = int'(trk_sh_used[13*(idx/2)+:13]);
    return wrap(consumed[idx] - outstanding);
  endfunction

  // Per-cycle checks on the outputs of this cycle
  task automatic check_outputs();
    int sh_out;
    int exp_sh;
    int view;
    int rx_sh;

    // Tracker against the reference. The shared used count shows returns one
    // cycle after they are taken, the reserved view one cycle later still.
    exp_sh = 0;
    for (int i = 0; i < NIDX; i++) begin
      int lag;
      lag  = (i % 2 == 0) ? 2 : 1;
      view = view_returned(i);
      check(view == ret_hist[lag][i], $sformatf(
            "index %0d returned view %0d, model %0d", i, view, ret_hist[lag][i]));
      if (i % 2 == 1) exp_sh += wrap(consumed[i] - ret_hist[3][i]);
    end
    check(int'(trk_sh_avail) == SHARED - exp_sh, $sformatf(
          "shared available %0d, model %0d", trk_sh_avail, SHARED - exp_sh));
    check(ev_sync == reject_hist[1], "sync reject event");
    if (ev_sync) ev_sync_seen++;

    // Sender never holds more credits than the receiver has free
    rx_sh = 0;
    for (int i = 0; i < NIDX; i++) begin
      view = view_returned(i);
      check(wrap(freed[i] - view) <= wrap(consumed[i] - view), $sformatf(
            "index %0d sender returned %0d beyond freed %0d", i, view, freed[i]));
      if (i % 2 == 0) check(wrap(consumed[i] - freed[i]) <= RES, "reserved pool exceeded");
      else begin
        rx_sh += wrap(consumed[i] - freed[i]);
        check(wrap(consumed[i] - freed[i]) <= cap[i/2], "VC cap exceeded");
        if (wrap(consumed[i] - view) > max_outstanding) max_outstanding = wrap(consumed[i] - view);
      end
      check(wrap(freed_hist[2][i] - reported[i]) <= RES + SHARED, $sformatf(
            "index %0d reported %0d beyond freed %0d", i, reported[i], freed_hist[2][i]));
    end
    check(rx_sh <= SHARED, "shared pool exceeded");
  endtask

  // Commit stage model: draw and send one flit's credit information
  task automatic draw_flit();
    item_t item;
    int kind;
    int field;
    int idx;
    int expect_cnt;
    bit drop;

    item.due = cycle + LATENCY;
    item.is_sync = 1'b0;
    for (int i = 0; i < NIDX; i++) begin
      item.delta[i] = 0;
      item.value[i] = 0;
    end

    if (cr_sync_due || next_sync || force_sync) kind = 3;
    else if (cr_credit_due) kind = 2;
    else kind = ($urandom_range(0, 1) == 0) ? 0 : 1;
    next_sync = 1'b0;
    cm_draw_valid = 1'b1;
    cm_draw_type = 3'(kind);
    draws++;

    if (kind == 3) begin
      sync_draws++;
      item.is_sync = 1'b1;
      for (int i = 0; i < NIDX; i++) begin
        item.value[i] = int'(cr_sync_cnt[13*i+:13]);
        check(item.value[i] == freed_hist[1][i], $sformatf(
              "sync count %0d of index %0d, freed %0d", item.value[i], i, freed_hist[1][i]));
        reported[i] = item.value[i];
      end
      if (watch_idx >= 0 && watch_latency < 0 && freed_hist[1][watch_idx] == freed[watch_idx])
        watch_latency = cycle - watch_cycle;
    end else if (kind == 2) begin
      credit_draws++;
      if (sync_after_credit) next_sync = 1'b1;
      for (int i = 0; i < NIDX; i++) begin
        expect_cnt = wrap(freed_hist[2][i] - reported[i]);
        if (expect_cnt > 255) expect_cnt = 255;
        item.delta[i] = int'(cr_credit_payload[8*i+:8]);
        check(item.delta[i] == expect_cnt, $sformatf(
              "credit payload %0d of index %0d, pending %0d", item.delta[i], i, expect_cnt));
      end
      for (int i = 0; i < NIDX; i++) reported[i] = wrap(reported[i] + item.delta[i]);
      if (watch_idx >= 0 && watch_latency < 0 && item.delta[watch_idx] > 0)
        watch_latency = cycle - watch_cycle;
    end else begin
      for (field = 0; field < 2; field++) begin
        if (cr_slot0_cu[13*field]) begin
          idx = {cr_slot0_cu[13*field+1+:3], cr_slot0_cu[13*field+4]};
          expect_cnt = wrap(freed_hist[2][idx] - reported[idx]);
          if (expect_cnt > 255) expect_cnt = 255;
          check(item.delta[idx] == 0, "one index in both slot-0 fields");
          item.delta[idx] = int'(cr_slot0_cu[13*field+5+:8]);
          check(item.delta[idx] == expect_cnt && expect_cnt > 0, $sformatf(
                "slot-0 count %0d of index %0d, pending %0d", item.delta[idx], idx, expect_cnt));
          if (idx == watch_idx && watch_latency < 0) watch_latency = cycle - watch_cycle;
        end
      end
      for (int i = 0; i < NIDX; i++) reported[i] = wrap(reported[i] + item.delta[i]);
    end

    // Channel loss
    drop = 1'b0;
    if (drop_burst > 0) begin
      drop = 1'b1;
      drop_burst--;
    end else if ($urandom_range(0, 999) < loss_permille) drop = 1'b1;
    if (!drop) chan.push_back(item);
  endtask

  // Apply a delivered item to the reference tracker
  function automatic bit model_apply(item_t item);
    bit reject = 1'b0;
    for (int i = 0; i < NIDX; i++) begin
      if (item.is_sync) begin
        if (wrap(item.value[i] - returned[i]) <= wrap(consumed[i] - returned[i]))
          returned[i] = item.value[i];
        else reject = 1'b1;
      end else begin
        returned[i] = wrap(returned[i] + item.delta[i]);
      end
    end
    return reject;
  endfunction

  // Packer model: up to two messages a cycle within the tracker outputs
  task automatic send_messages();
    int vc;
    int size;
    int res_used[NVC];
    int sh_used_now[NVC];
    int sh_taken;
    int pool;
    int n;

    sh_taken = 0;
    for (int v = 0; v < NVC; v++) begin
      res_used[v] = 0;
      sh_used_now[v] = 0;
    end
    n = 0;
    for (int k = 0; k < 2; k++) begin
      if ($urandom_range(0, 99) >= send_pct) continue;
      if (send_vcs == '0) continue;
      do vc = $urandom_range(0, NVC - 1); while (!send_vcs[vc]);
      size = $urandom_range(1, max_size);
      pool = -1;
      if (int'(trk_res_avail[13*vc+:13]) - res_used[vc] >= size) pool = 0;
      else if (int'(trk_sh_avail) - sh_taken >= size &&
               int'(trk_sh_used[13*vc+:13]) + sh_used_now[vc] + size <= cap[vc])
        pool = 1;
      if (pool < 0) continue;
      if (pool == 0) res_used[vc] += size;
      else begin
        sh_taken += size;
        sh_used_now[vc] += size;
      end
      pk_debit_valid[n] = 1'b1;
      pk_debit_vc[3*n+:3] = 3'(vc);
      pk_debit_pool[n] = 1'(pool);
      pk_debit_cnt[5*n+:5] = 5'(size);
      consumed[2*vc+pool] = wrap(consumed[2*vc+pool] + size);
      sent_total[vc] += size;
      rx_fifo[vc].push_back('{pool, size});
      n++;
    end
  endtask

  // Consumer model: free whole messages on two ports
  task automatic free_messages();
    msg_t m;
    int vc;
    bit [NVC-1:0] ready;
    for (int k = 0; k < 2; k++) begin
      if ($urandom_range(0, 99) >= free_pct) continue;
      ready = '0;
      for (int v = 0; v < NVC; v++) ready[v] = !stall_vcs[v] && rx_fifo[v].size() > 0;
      if (ready == '0) continue;
      do vc = $urandom_range(0, NVC - 1); while (!ready[vc]);
      m = rx_fifo[vc].pop_front();
      cn_free_valid[k] = 1'b1;
      cn_free_vc[3*k+:3] = 3'(vc);
      cn_free_pool[k] = 1'(m.pool);
      cn_free_cnt[5*k+:5] = 5'(m.size);
      freed[2*vc+m.pool] = wrap(freed[2*vc+m.pool] + m.size);
    end
  endtask

  // Free one message of a given VC now, on port 0
  task automatic free_one(int vc);
    msg_t m;
    m = rx_fifo[vc].pop_front();
    cn_free_valid[0] = 1'b1;
    cn_free_vc[2:0] = 3'(vc);
    cn_free_pool[0] = 1'(m.pool);
    cn_free_cnt[4:0] = 5'(m.size);
    freed[2*vc+m.pool] = wrap(freed[2*vc+m.pool] + m.size);
  endtask

  // Per-cycle testbench step, half a cycle after the clock edge
  bit free_request = 1'b0;
  int free_request_vc = 0;
  always @(negedge clk) begin
    item_t item;
    bit reject;
    if (running) begin
      cycle++;
      check_outputs();

      cm_draw_valid = 1'b0;
      cn_free_valid = '0;
      pk_debit_valid = '0;
      rc_valid = 1'b0;
      rc_sync_valid = 1'b0;

      // Deliver credit information in flit order
      reject = 1'b0;
      if (chan.size() > 0 && chan[0].due <= cycle) begin
        item   = chan.pop_front();
        reject = model_apply(item);
        if (item.is_sync) begin
          rc_sync_valid = 1'b1;
          for (int i = 0; i < NIDX; i++) rc_sync_cnt[13*i+:13] = 13'(item.value[i]);
          syncs_applied++;
        end else begin
          rc_valid = 1'b1;
          for (int i = 0; i < NIDX; i++) begin
            rc_mask[i] = item.delta[i] != 0;
            rc_cnt[8*i+:8] = 8'(item.delta[i]);
          end
        end
      end

      // Draw a flit every second cycle
      if (cycle - last_draw >= 2) begin
        draw_flit();
        last_draw = cycle;
      end

      send_messages();
      if (free_request) begin
        free_one(free_request_vc);
        free_request = 1'b0;
      end else free_messages();

      // Shift the reference history
      for (int h = HIST - 1; h > 0; h--) begin
        ret_hist[h] = ret_hist[h-1];
        freed_hist[h] = freed_hist[h-1];
        reject_hist[h] = reject_hist[h-1];
      end
      ret_hist[0] = returned;
      freed_hist[0] = freed;
      reject_hist[0] = reject;
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_credit: watchdog at cycle %0d", cycle);
      $display("tb_credit: %0d checks, %0d errors", checks, errors + 1);
      $fatal(1);
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Flush both units and advertise the pool sizes again
  task automatic restart_link();
    running = 1'b0;
    @(negedge clk);
    lc_flush = 1'b1;
    cm_draw_valid = 1'b0;
    cn_free_valid = '0;
    pk_debit_valid = '0;
    rc_valid = 1'b0;
    rc_sync_valid = 1'b0;
    @(negedge clk);
    lc_flush = 1'b0;
    for (int v = 0; v < NVC; v++) rc_init_res[13*v+:13] = 13'(RES);
    rc_init_shared = 13'(SHARED);
    rc_init_valid  = 1'b1;
    @(negedge clk);
    rc_init_valid = 1'b0;
    for (int i = 0; i < NIDX; i++) begin
      consumed[i] = 0;
      freed[i] = 0;
      reported[i] = 0;
      returned[i] = 0;
    end
    for (int h = 0; h < HIST; h++) begin
      ret_hist[h] = returned;
      freed_hist[h] = freed;
      reject_hist[h] = 1'b0;
    end
    for (int v = 0; v < NVC; v++) rx_fifo[v].delete();
    chan.delete();
    last_draw = cycle - 10;
    next_sync = 1'b0;
    @(negedge clk);
    running = 1'b1;
  endtask

  // Stop traffic, free everything, and check that every credit returns
  task automatic drain_and_check(string name);
    send_pct = 0;
    free_pct = 100;
    stall_vcs = '0;
    loss_permille = 0;
    drop_burst = 0;
    wait_cycles(3000);
    force_sync = 1'b1;
    wait_cycles(4);
    force_sync = 1'b0;
    wait_cycles(LATENCY + 20);
    for (int i = 0; i < NIDX; i++) begin
      check(view_returned(i) == consumed[i] && freed[i] == consumed[i], $sformatf(
            "%s: index %0d not drained (consumed %0d, freed %0d, returned %0d)",
            name,
            i,
            consumed[i],
            freed[i],
            view_returned(
                i
            )
            ));
    end
    $display("tb_credit: %s drained at cycle %0d, %0d checks, %0d errors", name, cycle, checks,
             errors);
  endtask

  int rejects_before;
  int credit_pct_x100;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_credit: seed %0d", seed);
    for (int v = 0; v < NVC; v++) sent_total[v] = 0;
    for (int v = 0; v < NVC; v++) cap[v] = SHARED;

    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    // Random traffic with loss and frequent syncs
    $display("tb_credit: random traffic with loss");
    restart_link();
    cfg_sync_interval = 16'd64;
    for (int v = 0; v < NVC; v++) cap[v] = 2000;
    send_pct = 60;
    free_pct = 70;
    loss_permille = 20;
    wait_cycles(20000);
    check(ev_sync_seen == 0, "sync rejected under random traffic");

    // Flush and reset in the middle of traffic
    $display("tb_credit: flush under traffic");
    restart_link();
    wait_cycles(2000);
    $display("tb_credit: reset under traffic");
    running = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    cm_draw_valid = 1'b0;
    cn_free_valid = '0;
    pk_debit_valid = '0;
    rc_valid = 1'b0;
    rc_sync_valid = 1'b0;
    @(negedge clk);
    check(
        cr_slot0_cu == '0 && !cr_credit_due && !cr_sync_due && cr_sync_cnt == '0 &&
          trk_res_avail == '0 && trk_sh_used == '0 && trk_sh_avail == '0 && !ev_sync,
        "outputs not quiet in reset");
    rst_n = 1'b1;
    restart_link();
    wait_cycles(5000);
    drain_and_check("random traffic");

    // One VC far above half the counter range, deltas lost
    $display("tb_credit: accept rule above half range");
    restart_link();
    cfg_sync_interval = 16'd512;
    for (int v = 0; v < NVC; v++) cap[v] = SHARED;
    send_vcs  = 8'b0000_0100;
    stall_vcs = 8'b0000_0100;
    send_pct  = 100;
    free_pct  = 0;
    wait_cycles(3000);
    check(wrap(consumed[5] - freed[5]) > 6000, $sformatf(
          "half range case reached only %0d outstanding", wrap(consumed[5] - freed[5])));
    send_pct = 0;
    loss_permille = 1000;
    stall_vcs = '0;
    free_pct = 100;
    wait_cycles(300);
    loss_permille = 0;
    free_pct = 0;
    rejects_before = ev_sync_seen;
    force_sync = 1'b1;
    wait_cycles(4);
    force_sync = 1'b0;
    wait_cycles(LATENCY + 10);
    check(ev_sync_seen == rejects_before, "sync rejected above half range");
    check(view_returned(5) == freed[5], $sformatf(
          "view %0d after sync, freed %0d", view_returned(5), freed[5]));
    $display("tb_credit: largest outstanding on one index %0d", max_outstanding);
    send_vcs = '1;
    drain_and_check("half range");

    // Sync drawn right after a credit flit while deltas are pending
    $display("tb_credit: sync right behind a credit flit");
    restart_link();
    cfg_credit_thresh = 8'd1;
    cfg_sync_interval = 16'd4096;
    sync_after_credit = 1'b1;
    send_pct = 80;
    free_pct = 90;
    max_size = 4;
    wait_cycles(6000);
    check(credit_draws > 10, $sformatf("only %0d credit flits drawn", credit_draws));
    sync_after_credit = 1'b0;
    max_size = 19;
    cfg_credit_thresh = 8'd16;
    drain_and_check("sync behind credit flit");

    // Counter wrap during a loss burst
    $display("tb_credit: counter wrap during a loss burst");
    restart_link();
    cfg_sync_interval = 16'd128;
    send_vcs = 8'b0000_0001;
    send_pct = 100;
    free_pct = 100;
    wait_cycles(3000);
    drop_burst = 24;
    wait_cycles(6000);
    drop_burst = 24;
    wait_cycles(3000);
    check(sent_total[0] > 2 * MOD, $sformatf("VC 0 sent only %0d slots", sent_total[0]));
    send_vcs = '1;
    drain_and_check("counter wrap");

    // Latency of a single freed slot at the default threshold and timer
    $display("tb_credit: latency of a freed slot");
    restart_link();
    cfg_sync_interval = 16'd512;
    cfg_credit_thresh = 8'd16;
    cfg_credit_timer = 8'd32;
    free_pct = 0;
    for (int v = 0; v < NVC; v++) begin
      send_vcs = 8'(1 << v);
      max_size = 1;
      send_pct = 100;
      wait_cycles(1);
      send_pct = 0;
      wait_cycles(20);
      watch_idx = 2 * v;
      watch_latency = -1;
      watch_cycle = cycle + 1;
      free_request_vc = v;
      free_request = 1'b1;
      wait_cycles(120);
      check(watch_latency >= 0 && watch_latency <= 64, $sformatf(
            "VC %0d freed slot reported after %0d cycles", v, watch_latency));
      $display("tb_credit: VC %0d freed slot reported after %0d cycles", v, watch_latency);
    end
    watch_idx = -1;
    max_size  = 19;
    send_vcs  = '1;
    drain_and_check("latency");

    // Credit flits under steady freeing
    $display("tb_credit: credit flit share under steady freeing");
    restart_link();
    cfg_sync_interval = 16'd512;
    for (int v = 0; v < NVC; v++) cap[v] = 2000;
    send_pct = 45;
    free_pct = 45;
    draws = 0;
    credit_draws = 0;
    wait_cycles(40000);
    credit_pct_x100 = (draws > 0) ? (10000 * credit_draws) / draws : 10000;
    $display("tb_credit: %0d credit flits in %0d flits (%0d.%02d%%)", credit_draws, draws,
             credit_pct_x100 / 100, credit_pct_x100 % 100);
    check(credit_pct_x100 <= 100, "credit flits above 1% of flits");
    drain_and_check("steady freeing");

    check(ev_sync_seen == 0, $sformatf("%0d sync rejects", ev_sync_seen));
    $display("tb_credit: %0d syncs applied", syncs_applied);
    $display("tb_credit: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  end

endmodule
