// Flit packer unit testbench

module tb_tx_packer;

`ifdef TB_SWITCH
  localparam bit SWITCH_BUILD = 1'b1;
`else
  localparam bit SWITCH_BUILD = 1'b0;
`endif
  localparam int NSRC = SWITCH_BUILD ? 8 : 20;
  // The switch build keeps an open message across a flush and grants six rows ahead
  localparam int KEEP_OPEN_MSG = SWITCH_BUILD ? 1 : 0;
  localparam int GRANT_LEAD_ROWS = SWITCH_BUILD ? 6 : 8;
  localparam int NVC = 8;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int DRAIN_CYCLES = 20000;

  // Source maps. In the endpoint port p class c is source 4p+c and class c
  // responses are source 16+c. In the switch port source v is VC v.
  function automatic logic [NSRC*3-1:0] vc_map();
    for (int s = 0; s < NSRC; s++) begin
      if (SWITCH_BUILD) vc_map[3*s+:3] = 3'(s);
      else vc_map[3*s+:3] = (s < 16) ? 3'(s % 4) : 3'(s - 12);
    end
  endfunction

  function automatic logic [NSRC*2-1:0] port_map();
    for (int s = 0; s < NSRC; s++) port_map[2*s+:2] = (SWITCH_BUILD || s >= 16) ? 2'd0 : 2'(s / 4);
  endfunction

  localparam logic [NSRC*3-1:0] SRC_VC = vc_map();
  localparam logic [NSRC*2-1:0] SRC_PORT = port_map();

  // Message and slot encodings as the flit format defines them
  localparam int OP_RD_REQ = 0;
  localparam int OP_WR_REQ = 1;
  localparam int OP_RD_RSP = 2;
  localparam int OP_WR_RSP = 3;
  localparam logic [1:0] SK_EMPTY = 2'd0;
  localparam logic [1:0] SK_HDR = 2'd1;
  localparam logic [1:0] SK_DATA = 2'd2;
  localparam logic [1:0] SK_STRB = 2'd3;

  // Traffic shapes
  localparam int MIX_RANDOM = 0;
  localparam int MIX_W64 = 1;
  localparam int MIX_W64_256 = 2;
  localparam int MIX_W17 = 3;
  localparam int MIX_W16 = 4;
  localparam int MIX_RD_REQ = 5;
  localparam int MIX_RD_WR = 6;
  localparam int MIX_FIXED = 7;
  localparam int MIX_RD_REQ_ANY = 8;
  localparam int MIX_WR_RSP = 9;
  localparam int MIX_SIZED = 10;
  localparam int MIX_RD_ONE = 11;

  // Response lengths of the read requests of the four ports (the four request VCs
  // in the switch build). Under weights 1:1:2:4 the shares of response data then
  // differ from the shares of requests, and no source needs more than the one grant
  // per cycle it can get.
  localparam int RD_REQ_RLEN[4] = '{2, 4, 8, 16};

  class tb_msg;
    int src;
    int op;
    int total;
    int charge;
    int vc;
    int born;
    logic [127:0] slot[$];
    logic [1:0] kind[$];
  endclass

  logic clk = 1'b0;
  logic rst_n;
  logic lc_up = 1'b0;
  logic lc_flush = 1'b0;
  logic [NSRC-1:0] src_valid = '0;
  wire [NSRC-1:0] src_ready;
  logic [NSRC*1024-1:0] src_row = '0;
  logic [NSRC*4-1:0] src_nslots = '0;
  logic [NSRC-1:0] src_eom = '0;
  logic [63:0] cfg_vc_weight = {8{8'd1}};
  logic [31:0] cfg_port_weight = {4{8'd1}};
  logic [103:0] cfg_vc_cap = {8{13'd7552}};
  logic [103:0] trk_res_avail = {8{13'd64}};
  logic [103:0] trk_sh_used = '0;
  logic [12:0] trk_sh_avail = 13'd7552;
  wire [1:0] pk_debit_valid;
  wire [5:0] pk_debit_vc;
  wire [1:0] pk_debit_pool;
  wire [9:0] pk_debit_cnt;
  wire pk_flit_valid;
  logic pk_flit_ready = 1'b0;
  wire [2047:0] pk_flit_data;
  wire [29:0] pk_flit_kinds;

  tbl_tx_packer #(
      .NSRC           (NSRC),
      .SRC_VC         (SRC_VC),
      .SRC_PORT       (SRC_PORT),
      .KEEP_OPEN_MSG  (KEEP_OPEN_MSG),
      .GRANT_LEAD_ROWS(GRANT_LEAD_ROWS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_up          (lc_up),
      .lc_flush       (lc_flush),
      .src_valid      (src_valid),
      .src_ready      (src_ready),
      .src_row        (src_row),
      .src_nslots     (src_nslots),
      .src_hdr        ('0),
      .src_eom        (src_eom),
      .cfg_vc_weight  (cfg_vc_weight),
      .cfg_port_weight(cfg_port_weight),
      .cfg_vc_cap     (cfg_vc_cap),
      .trk_res_avail  (trk_res_avail),
      .trk_sh_used    (trk_sh_used),
      .trk_sh_avail   (trk_sh_avail),
      .pk_debit_valid (pk_debit_valid),
      .pk_debit_vc    (pk_debit_vc),
      .pk_debit_pool  (pk_debit_pool),
      .pk_debit_cnt   (pk_debit_cnt),
      .pk_flit_valid  (pk_flit_valid),
      .pk_flit_ready  (pk_flit_ready),
      .pk_flit_data   (pk_flit_data),
      .pk_flit_kinds  (pk_flit_kinds)
  );

  always #1 clk = ~clk;

  // Results
  int checks = 0;
  int errors = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // Random numbers, the same sequence in every simulator
  longint unsigned rng = 64'h9E3779B97F4A7C15;

  function automatic int unsigned rnd32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[47:16];
  endfunction

  function automatic int rnd(input int n);
    return int'(rnd32() % n);
  endfunction

  function automatic int rnd_range(input int lo, input int hi);
    return lo + rnd(hi - lo + 1);
  endfunction

  function automatic logic [127:0] rnd_slot();
    return {rnd32(), rnd32(), rnd32(), rnd32()};
  endfunction

  // Scenario settings
  int mix[NSRC];
  bit gen_on[NSRC];
  int valid_pct = 100;
  int ready_mode = 0;
  int ready_pct = 100;
  int ret_min = 1;
  int ret_max = 1;
  int res_size[NVC];
  int sh_size = 7552;
  bit lc_up_toggle = 1'b0;
  bit weight_toggle = 1'b0;
  logic [63:0] vc_weight = {8{8'd1}};
  logic [31:0] port_weight = {4{8'd1}};
  int fixed_len = 4;
  int src_len[NSRC];

  // Paced sources offer pace_rate slots per 1000 cycles, with at most
  // PACE_WAIT_MAX messages due and not yet presented. A rate of 0 keeps a
  // source full.
  localparam int PACE_WAIT_MAX = 4;
  int pace_rate[NSRC];
  int pace_acc [NSRC];
  int pace_due [NSRC];

  // Build a message for a source
  function automatic tb_msg new_msg(input int s);
    tb_msg m = new();
    logic [127:0] hdr;
    int len = 0;
    int nstrb = 0;
    int rlen = 0;
    bit partial = 1'b0;
    bit request = SWITCH_BUILD ? s < 4 : s < 16;
    int rd_group = SWITCH_BUILD ? s % 4 : s / 4;
    m.src = s;
    m.vc  = int'(SRC_VC[3*s+:3]);
    case (mix[s])
      MIX_W64: begin
        m.op = request ? OP_WR_REQ : OP_RD_RSP;
        len  = 4;
      end
      MIX_W64_256: begin
        m.op = request ? OP_WR_REQ : OP_RD_RSP;
        len  = rnd_range(4, 16);
      end
      MIX_W17: begin
        m.op = request ? OP_WR_REQ : OP_RD_RSP;
        len  = 16;
      end
      MIX_W16: begin
        m.op = request ? OP_WR_REQ : OP_RD_RSP;
        len  = 15;
      end
      MIX_RD_REQ: begin
        m.op = OP_RD_REQ;
        rlen = RD_REQ_RLEN[rd_group];
      end
      MIX_FIXED: begin
        m.op = request ? OP_WR_REQ : OP_RD_RSP;
        len  = fixed_len;
      end
      MIX_SIZED: begin
        m.op = request ? OP_WR_REQ : OP_RD_RSP;
        len  = src_len[s];
      end
      // Read requests of one response data slot, charged two slots
      MIX_RD_ONE: begin
        m.op = OP_RD_REQ;
        rlen = 1;
      end
      // One-slot read requests charged 2 to 17 slots, and one-slot write responses
      MIX_RD_REQ_ANY: begin
        m.op = OP_RD_REQ;
        rlen = rnd_range(1, 16);
      end
      MIX_WR_RSP: m.op = OP_WR_RSP;
      // Reads and writes of 64 to 256 B, half of the messages one slot long
      MIX_RD_WR: begin
        m.op = request ? rnd(2) : 2 + rnd(2);
        if (m.op == OP_RD_REQ) rlen = rnd_range(4, 16);
        else if (m.op != OP_WR_RSP) len = rnd_range(4, 16);
      end
      default: begin
        m.op = request ? rnd(2) : 2 + rnd(2);
        case (m.op)
          OP_RD_REQ: rlen = rnd_range(1, 16);
          OP_WR_REQ: begin
            len = rnd_range(1, 16);
            partial = rnd(3) == 0;
          end
          OP_RD_RSP: len = rnd_range(1, 16);
          default:   len = 0;
        endcase
      end
    endcase
    if (partial) nstrb = (len > 8) ? 2 : 1;
    m.total = 1 + nstrb + len;
    m.charge = (m.op == OP_RD_REQ) ? 1 + rlen : m.total;
    hdr = rnd_slot();
    hdr[1:0] = m.op[1:0];
    hdr[4:2] = m.vc[2:0];
    hdr[10:6] = len[4:0];
    hdr[11] = partial;
    if (request) hdr[13:12] = SRC_PORT[2*s+:2];
    if (m.op == OP_RD_REQ) hdr[46:42] = rlen[4:0];
    m.slot.push_back(hdr);
    m.kind.push_back(SK_HDR);
    for (int i = 0; i < nstrb; i++) begin
      m.slot.push_back(rnd_slot());
      m.kind.push_back(SK_STRB);
    end
    for (int i = 0; i < len; i++) begin
      m.slot.push_back(rnd_slot());
      m.kind.push_back(SK_DATA);
    end
    return m;
  endfunction

  function automatic int source_of(input logic [127:0] hdr);
    int vc = int'(hdr[4:2]);
    if (SWITCH_BUILD) return vc;
    if (vc < 4) return 4 * int'(hdr[13:12]) + vc;
    return 16 + vc - 4;
  endfunction

  // Expected messages per source, debits in grant order, credits to return
  tb_msg exp_q[NSRC][$];
  int debit_vc_q[$];
  int debit_pool_q[$];
  int debit_cnt_q[$];
  int ret_due_q[$];
  int ret_vc_q[$];
  int ret_pool_q[$];
  int ret_cnt_q[$];

  // Statistics switch and the slots each source put into its queue
  bit stat_on = 1'b0;
  int stat_src_taken[NSRC];
  int stat_src_rows[NSRC];
  int stat_src_held[NSRC];

  // Source drivers. A source marked stop_mid halts after the first row of its
  // next message until the mark is cleared.
  bit stop_mid[NSRC];
  tb_msg drv_msg[NSRC];
  int drv_row[NSRC];
  int accepted_msgs = 0;

  task automatic present_row(input int s);
    tb_msg m = drv_msg[s];
    int first = 8 * drv_row[s];
    int n = (m.total - first > 8) ? 8 : m.total - first;
    for (int k = 0; k < 8; k++)
      src_row[1024*s+128*k+:128] <= (k < n) ? m.slot[first+k] : rnd_slot();
    src_nslots[4*s+:4] <= 4'(n);
    src_eom[s] <= (first + n == m.total);
    src_valid[s] <= 1'b1;
  endtask

  // Slots of the next message of a paced source
  function automatic int paced_slots(input int s);
    if (mix[s] == MIX_WR_RSP || mix[s] == MIX_RD_ONE) return 1;
    if (mix[s] == MIX_SIZED) return 1 + src_len[s];
    return 1 + fixed_len;
  endfunction

  // Charge of the next message of a paced source
  function automatic int paced_charge(input int s);
    return (mix[s] == MIX_RD_ONE) ? 2 : paced_slots(s);
  endfunction

  // Make messages due at each paced source's rate
  task automatic pace_sources();
    int need;
    for (int s = 0; s < NSRC; s++) begin
      if (pace_rate[s] == 0 || !gen_on[s]) continue;
      need = 1000 * paced_slots(s);
      pace_acc[s] += pace_rate[s];
      if (pace_acc[s] >= need) begin
        if (pace_due[s] < PACE_WAIT_MAX) begin
          pace_due[s]++;
          pace_acc[s] -= need;
        end else begin
          pace_acc[s] = need;
        end
      end
    end
  endtask

  task automatic drive_sources();
    bit taken;
    for (int s = 0; s < NSRC; s++) begin
      taken = src_valid[s] && src_ready[s];
      if (taken && stat_on) stat_src_rows[s]++;
      if (stat_on && src_valid[s] && !src_ready[s]) stat_src_held[s]++;
      if (taken) begin
        if (src_eom[s]) begin
          if (stat_on) stat_src_taken[s] += drv_msg[s].total;
          exp_q[s].push_back(drv_msg[s]);
          accepted_msgs++;
          drv_msg[s].born = cycle;
          drv_msg[s] = null;
        end else begin
          drv_row[s]++;
        end
      end
      if (src_valid[s] && !taken) continue;
      if (drv_msg[s] != null) begin
        if (stop_mid[s] && drv_row[s] > 0) src_valid[s] <= 1'b0;
        else if (rnd(100) < valid_pct) present_row(s);
        else src_valid[s] <= 1'b0;
      end else if (gen_on[s] && (pace_rate[s] == 0 || pace_due[s] > 0) && rnd(
              100
          ) < valid_pct) begin
        if (pace_rate[s] != 0) pace_due[s]--;
        drv_msg[s] = new_msg(s);
        drv_row[s] = 0;
        present_row(s);
      end else begin
        src_valid[s] <= 1'b0;
      end
    end
  endtask

  // Credit tracker model
  bit ret_held[NVC];
  int used_res[NVC];
  int used_sh[NVC];
  int cap_now[NVC];
  int cap_prev[NVC];
  int cap_prev2[NVC];
  int debits_seen = 0;
  int peak_sh = 0;
  int peak_res0 = 0;
  int peak_cap0 = 0;
  int credit_waits = 0;

  function automatic int sh_total();
    int t = 0;
    for (int v = 0; v < NVC; v++) t += used_sh[v];
    return t;
  endfunction

  task automatic track_credits();
    int v, pool, cnt, cap_max;
    for (int i = 0; i < 2; i++) begin
      if (pk_debit_valid[i]) begin
        v = int'(pk_debit_vc[3*i+:3]);
        pool = int'(pk_debit_pool[i]);
        cnt = int'(pk_debit_cnt[5*i+:5]);
        cap_max = cap_now[v];
        if (cap_prev[v] > cap_max) cap_max = cap_prev[v];
        if (cap_prev2[v] > cap_max) cap_max = cap_prev2[v];
        debits_seen++;
        check(cnt >= 1 && cnt <= 19, $sformatf("debit %0d has count %0d", i, cnt));
        if (pool == 0) begin
          check(used_res[v] + cnt <= res_size[v], $sformatf(
                "VC %0d reserved pool overdrawn: %0d used + %0d > %0d",
                v,
                used_res[v],
                cnt,
                res_size[v]
                ));
          used_res[v] += cnt;
        end else begin
          check(sh_total() + cnt <= sh_size, $sformatf(
                "shared pool overdrawn: %0d used + %0d > %0d", sh_total(), cnt, sh_size));
          check(used_sh[v] + cnt <= cap_max, $sformatf(
                "VC %0d cap exceeded: %0d used + %0d > %0d", v, used_sh[v], cnt, cap_max));
          used_sh[v] += cnt;
        end
        if (sh_total() > peak_sh) peak_sh = sh_total();
        if (used_res[0] > peak_res0) peak_res0 = used_res[0];
        if (used_sh[0] > peak_cap0) peak_cap0 = used_sh[0];
        debit_vc_q.push_back(v);
        debit_pool_q.push_back(pool);
        debit_cnt_q.push_back(cnt);
      end
    end

    // Return credits that are due
    for (int i = ret_due_q.size() - 1; i >= 0; i--) begin
      if (ret_due_q[i] <= cycle && !ret_held[ret_vc_q[i]]) begin
        if (ret_pool_q[i] == 0) used_res[ret_vc_q[i]] -= ret_cnt_q[i];
        else used_sh[ret_vc_q[i]] -= ret_cnt_q[i];
        ret_due_q.delete(i);
        ret_vc_q.delete(i);
        ret_pool_q.delete(i);
        ret_cnt_q.delete(i);
      end
    end

    for (int w = 0; w < NVC; w++) begin
      trk_res_avail[13*w+:13] <= 13'(res_size[w] - used_res[w]);
      trk_sh_used[13*w+:13]   <= 13'(used_sh[w]);
      cap_prev2[w] = cap_prev[w];
      cap_prev[w]  = cap_now[w];
      cap_now[w]   = int'(cfg_vc_cap[13*w+:13]);
    end
    trk_sh_avail <= 13'(sh_size - sh_total());
  endtask

  // Flit monitor
  tb_msg mon_msg;
  int mon_pos = 0;
  int mon_pool = 0;
  int stat_flits = 0;
  int stat_flits3 = 0;
  int gap_flits = 0;
  int gap_flits3 = 0;
  int gap_closed = 0;
  int stat_slots = 0;
  int stat_ready = 0;
  int stat_src_slots[NSRC];
  int stat_src_msgs[NSRC];
  int delivered_msgs = 0;
  int partial_flits = 0;
  int stat_lat_min = 0;

  task automatic monitor_flits();
    bit tail_empty = 1'b0;
    int hdrs = 0;
    int used = 0;
    int src, dv, dc;
    logic [  1:0] k;
    logic [127:0] d;
    if (stat_on && pk_flit_ready) stat_ready++;
    if (!(pk_flit_valid && pk_flit_ready)) return;
    check(pk_flit_data[127:0] == 128'd0, "slot 0 of a packed flit is not zero");
    for (int s = 1; s < 16; s++) begin
      k = pk_flit_kinds[2*(s-1)+:2];
      d = pk_flit_data[128*s+:128];
      if (k == SK_EMPTY) begin
        check(d == 128'd0, $sformatf("empty slot %0d is not zero", s));
        check(mon_msg == null, $sformatf("message broken by empty slot %0d", s));
        tail_empty = 1'b1;
        continue;
      end
      used++;
      check(!tail_empty, $sformatf("slot %0d used after an empty slot", s));
      if (mon_msg == null) begin
        if (k != SK_HDR) begin
          fail($sformatf("slot %0d of kind %0d outside a message", s, k));
          continue;
        end
        hdrs++;
        src = source_of(d);
        if (exp_q[src].size() == 0) begin
          fail($sformatf("unexpected message on VC %0d for source %0d", d[4:2], src));
          continue;
        end
        mon_msg = exp_q[src].pop_front();
        if (stat_on && cycle - mon_msg.born < stat_lat_min) stat_lat_min = cycle - mon_msg.born;
        mon_pos = 0;
        if (debit_vc_q.size() == 0) begin
          fail("message sent without a debit");
          mon_pool = 0;
        end else begin
          dv = debit_vc_q.pop_front();
          dc = debit_cnt_q.pop_front();
          mon_pool = debit_pool_q.pop_front();
          check(dv == mon_msg.vc, $sformatf("debit VC %0d for a message of VC %0d", dv, mon_msg.vc
                ));
          check(dc == mon_msg.total, $sformatf(
                "debit of %0d slots for a message of %0d", dc, mon_msg.total));
        end
        check(d[5] == 1'(mon_pool), $sformatf(
              "header pool bit %0d, debited pool %0d", d[5], mon_pool));
        d[5] = mon_msg.slot[0][5];
      end
      check(k == mon_msg.kind[mon_pos], $sformatf(
            "source %0d slot %0d of message: kind %0d, expected %0d",
            mon_msg.src,
            mon_pos,
            k,
            mon_msg.kind[mon_pos]
            ));
      check(d == mon_msg.slot[mon_pos], $sformatf(
            "source %0d slot %0d of message: data differs", mon_msg.src, mon_pos));
      mon_pos++;
      if (mon_pos == mon_msg.total) begin
        ret_due_q.push_back(cycle + rnd_range(ret_min, ret_max));
        ret_vc_q.push_back(mon_msg.vc);
        ret_pool_q.push_back(mon_pool);
        ret_cnt_q.push_back(mon_msg.total);
        if (stat_on) begin
          stat_src_slots[mon_msg.src] += mon_msg.charge;
          stat_src_msgs[mon_msg.src]++;
        end
        delivered_msgs++;
        mon_msg = null;
      end
    end
    if (used < 15) partial_flits++;
    if (stat_on) begin
      stat_flits++;
      stat_slots += used;
      if (hdrs == 3) stat_flits3++;
    end
  endtask

  // Assertions the testbench makes on every cycle
  bit lc_up_q = 1'b0;
  task automatic check_rules();
    if (pk_debit_valid != 2'b00) check(lc_up_q, "debit while the link was down");
    lc_up_q = lc_up;
  endtask

  // Drive the commit side ready
  task automatic drive_ready();
    case (ready_mode)
      0: pk_flit_ready <= rnd(100) < ready_pct;
      // The link takes one flit every second cycle
      1: pk_flit_ready <= (cycle % 2) == 0;
      default: pk_flit_ready <= ((cycle % 2) == 0) && (rnd(100) < ready_pct);
    endcase
  endtask

  // Random control changes
  task automatic drive_controls();
    if (lc_up_toggle && rnd(400) == 0) lc_up <= ~lc_up;
    else if (!lc_up_toggle) lc_up <= 1'b1;
    if (weight_toggle && rnd(300) == 0) begin
      for (int v = 0; v < NVC; v++) vc_weight[8*v+:8] = 8'(rnd_range(1, 8));
      for (int p = 0; p < 4; p++) port_weight[8*p+:8] = 8'(rnd_range(1, 8));
    end
    cfg_vc_weight   <= vc_weight;
    cfg_port_weight <= port_weight;
  endtask

  bit running = 1'b0;
  always @(posedge clk) begin
    if (running) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog: cycle limit reached");
        $display("tb_tx_packer: %0d checks, %0d errors", checks, errors);
        $fatal(1);
      end
      if (rst_n && !lc_flush) begin
        check_rules();
        track_credits();
        monitor_flits();
        pace_sources();
        drive_sources();
      end else begin
        src_valid <= '0;
      end
      drive_ready();
      drive_controls();
    end
  end

  // Clear the model after a flush or reset. A flush in the switch build keeps
  // each message whose first rows were taken, and its source goes on with the rest.
  int kept_msgs = 0;
  function automatic bit any_open_message();
    for (int s = 0; s < NSRC; s++) if (drv_msg[s] != null && drv_row[s] > 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic clear_model(input bit keep_open);
    for (int s = 0; s < NSRC; s++) begin
      exp_q[s].delete();
      if (keep_open && drv_msg[s] != null && drv_row[s] > 0) kept_msgs++;
      else drv_msg[s] = null;
    end
    debit_vc_q.delete();
    debit_pool_q.delete();
    debit_cnt_q.delete();
    ret_due_q.delete();
    ret_vc_q.delete();
    ret_pool_q.delete();
    ret_cnt_q.delete();
    for (int v = 0; v < NVC; v++) begin
      used_res[v] = 0;
      used_sh[v]  = 0;
    end
    mon_msg = null;
  endtask

  task automatic set_pools(input int res, input int shared, input int cap);
    for (int v = 0; v < NVC; v++) begin
      res_size[v] = res;
      cfg_vc_cap[13*v+:13] <= 13'(cap);
    end
    sh_size = shared;
  endtask

  task automatic set_traffic(input int shape, input bit [NSRC-1:0] on);
    for (int s = 0; s < NSRC; s++) begin
      mix[s] = shape;
      gen_on[s] = on[s];
    end
  endtask

  task automatic stats_reset();
    stat_flits  = 0;
    stat_flits3 = 0;
    stat_slots  = 0;
    stat_ready  = 0;
    for (int s = 0; s < NSRC; s++) begin
      stat_src_slots[s] = 0;
      stat_src_msgs[s]  = 0;
      stat_src_taken[s] = 0;
      stat_src_rows[s]  = 0;
      stat_src_held[s]  = 0;
    end
    stat_lat_min = 1 << 30;
    peak_sh = 0;
    peak_res0 = 0;
    peak_cap0 = 0;
  endtask

  function automatic bit model_empty();
    for (int s = 0; s < NSRC; s++) if (exp_q[s].size() != 0 || drv_msg[s] != null) return 1'b0;
    return mon_msg == null && debit_vc_q.size() == 0 && !pk_flit_valid;
  endfunction

  // Stop the sources and wait until every accepted message has left
  task automatic drain(input string name);
    int waited = 0;
    for (int s = 0; s < NSRC; s++) begin
      gen_on[s]   = 1'b0;
      stop_mid[s] = 1'b0;
    end
    for (int v = 0; v < NVC; v++) ret_held[v] = 1'b0;
    lc_up_toggle = 1'b0;
    while (!model_empty() && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(model_empty(), $sformatf("%s: messages left after %0d drain cycles", name, waited));
    repeat (ret_max + 4) @(posedge clk);
    for (int v = 0; v < NVC; v++) begin
      check(used_res[v] == 0 && used_sh[v] == 0, $sformatf(
            "%s: VC %0d credits not all returned", name, v));
    end
  endtask

  // Count over a window after a warm-up, leaving the traffic running
  task automatic measure_window(input string name, input int warm, input int measure);
    $display("tb_tx_packer: phase %s started at cycle %0d", name, cycle);
    repeat (warm) @(posedge clk);
    stats_reset();
    stat_on = 1'b1;
    repeat (measure) @(posedge clk);
    stat_on = 1'b0;
  endtask

  task automatic run_phase(input string name, input int warm, input int measure);
    int start_msgs = delivered_msgs;
    measure_window(name, warm, measure);
    drain(name);
    $display("tb_tx_packer: phase %s done, %0d messages delivered, %0d checks, %0d errors", name,
             delivered_msgs - start_msgs, checks, errors);
  endtask

  function automatic real percent(input int num, input int den);
    return (den == 0) ? 0.0 : 100.0 * real'(num) / real'(den);
  endfunction

  // Shares of four sources against weights 1:1:2:4
  task automatic check_shares(input string name, input int s0, input int s1, input int s2,
                              input int s3);
    int srcs[4] = '{s0, s1, s2, s3};
    int weights[4] = '{1, 1, 2, 4};
    int total = 0;
    real share, want;
    for (int i = 0; i < 4; i++) total += stat_src_slots[srcs[i]];
    for (int i = 0; i < 4; i++) begin
      share = percent(stat_src_slots[srcs[i]], total);
      want  = 100.0 * weights[i] / 8.0;
      $display(
          "tb_tx_packer: %s source %0d weight %0d: %0d slots, share %0.2f%% (weight share %0.2f%%)",
          name, srcs[i], weights[i], stat_src_slots[srcs[i]], share, want);
      check(share >= want * 0.97 && share <= want * 1.03, $sformatf(
            "%s: source %0d share %0.2f%% is not within 3%% of %0.2f%%", name, srcs[i], share, want
            ));
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(src_ready == '0 && !pk_flit_valid && pk_debit_valid == 2'b00,
            "a ready or valid output is set in reset");
    end
    @(posedge clk);
    clear_model(1'b0);
    rst_n <= 1'b1;
  endtask

  task automatic do_flush();
    lc_flush <= 1'b1;
    @(posedge clk);
    clear_model(KEEP_OPEN_MSG != 0);
    lc_flush <= 1'b0;
    @(posedge clk);
    check(!pk_flit_valid && pk_debit_valid == 2'b00, "flit or debit right after a flush");
  endtask

  // Shares of a set of saturated sources against their weights, and the link
  // use, which must reach 90% while they wait unless credit holds them back. A
  // weight of 0 counts as 1, as the registers define it.
  int case_srcs[NVC];
  int case_weights[NVC];

  task automatic check_weighted(input string name, input int count, input bit link_bound = 1'b1);
    int total = 0;
    int weight_sum = 0;
    real share, want;
    for (int i = 0; i < count; i++) begin
      total += stat_src_slots[case_srcs[i]];
      weight_sum += (case_weights[i] == 0) ? 1 : case_weights[i];
    end
    for (int i = 0; i < count; i++) begin
      share = percent(stat_src_slots[case_srcs[i]], total);
      want  = 100.0 * real'((case_weights[i] == 0) ? 1 : case_weights[i]) / real'(weight_sum);
      $display(
          "tb_tx_packer: %s source %0d weight %0d: %0d slots, share %0.2f%% (weight share %0.2f%%), %0d slots taken into its queue",
          name, case_srcs[i], case_weights[i], stat_src_slots[case_srcs[i]], share, want,
          stat_src_taken[case_srcs[i]]);
      check(share >= want * 0.97 && share <= want * 1.03, $sformatf(
            "%s: source %0d share %0.2f%% is not within 3%% of %0.2f%%",
            name,
            case_srcs[i],
            share,
            want
            ));
    end
    $display("tb_tx_packer: %s: %0d payload slots in %0d link slots (%0.2f%%)", name, stat_slots,
             15 * stat_ready, percent(stat_slots, 15 * stat_ready));
    if (link_bound)
      check(percent(stat_slots, 15 * stat_ready) >= 90.0, $sformatf(
            "%s: %0.2f%% of the link used, under 90%%", name, percent(stat_slots, 15 * stat_ready)
            ));
  endtask

  // Weighted cases: sources kept full with one message size, the shares counted
  // over a window after a warm-up
  string case_name;
  int case_data_slots;
  int case_count;
  bit case_by_port;
  int case_warm;
  int case_window;
  bit case_capped;

  task automatic set_case(input string name, input int data_slots, input int count, input int src0,
                          input int src1, input int src2, input int src3, input int weight0,
                          input int weight1, input int weight2, input int weight3,
                          input bit by_port, input int warm, input int window);
    case_name = name;
    case_data_slots = data_slots;
    case_count = count;
    case_srcs[0] = src0;
    case_srcs[1] = src1;
    case_srcs[2] = src2;
    case_srcs[3] = src3;
    case_weights[0] = weight0;
    case_weights[1] = weight1;
    case_weights[2] = weight2;
    case_weights[3] = weight3;
    case_by_port = by_port;
    case_warm = warm;
    case_window = window;
  endtask

  // One source of each VC: port 0 in the endpoint's request classes
  function automatic int vc_source(input int v);
    if (SWITCH_BUILD || v < 4) return v;
    return 12 + v;
  endfunction

  // Set a case of all eight VCs, one source each, with the weights given by byte
  task automatic set_case_vcs(input string name, input int data_slots, input logic [63:0] weights,
                              input int warm, input int window);
    case_name = name;
    case_data_slots = data_slots;
    case_count = NVC;
    for (int v = 0; v < NVC; v++) begin
      case_srcs[v] = vc_source(v);
      case_weights[v] = int'(weights[8*v+:8]);
    end
    case_by_port = 1'b0;
    case_warm = warm;
    case_window = window;
  endtask

  // A capped case has a first source that cannot carry its weight share
  task automatic pick_case(input int c);
    case_capped = 1'b0;
    if (SWITCH_BUILD) begin
      case (c)
        0: set_case("VC 2 at weight 0", 9, 4, 0, 1, 2, 3, 1, 1, 0, 1, 1'b0, 2000, 6000);
        1: set_case("VC 1 at weight 0", 9, 4, 0, 1, 2, 3, 1, 0, 1, 1, 1'b0, 2000, 6000);
        2: set_case("VC 6 at weight 0", 9, 4, 4, 5, 6, 7, 1, 1, 0, 1, 1'b0, 2000, 6000);
        3: set_case("equal weights, 17-slot", 16, 4, 0, 1, 2, 3, 1, 1, 1, 1, 1'b0, 2000, 40000);
        4: set_case("weights 64", 9, 4, 0, 1, 2, 3, 64, 64, 64, 64, 1'b0, 2000, 40000);
        5: set_case("weights 100:200:50:25", 9, 4, 0, 1, 2, 3, 100, 200, 50, 25, 1'b0, 2000, 40000);
        6:
        set_case("weights 100:200:50:25, 5-slot", 4, 4, 0, 1, 2, 3, 100, 200, 50, 25, 1'b0, 2000,
                 40000);
        7: set_case("weights 3:2", 9, 2, 0, 1, 0, 0, 3, 2, 0, 0, 1'b0, 2000, 20000);
        8: begin
          set_case("weights 128:1, 5-slot", 4, 2, 0, 1, 0, 0, 128, 1, 0, 0, 1'b0, 2000, 20000);
          case_capped = 1'b1;
        end
        9: begin
          set_case("weights 128:1:1, 5-slot", 4, 3, 0, 1, 2, 0, 128, 1, 1, 0, 1'b0, 2000, 20000);
          case_capped = 1'b1;
        end
        10: begin
          set_case("weights 200:1:1:1", 9, 4, 0, 1, 2, 3, 200, 1, 1, 1, 1'b0, 2000, 20000);
          case_capped = 1'b1;
        end
        11: set_case("weights 3:2, 16-slot", 15, 2, 0, 1, 0, 0, 3, 2, 0, 0, 1'b0, 2000, 20000);
        // VC 0 can carry only two thirds of the link, the other seven share the rest
        12: begin
          set_case_vcs("weights 255 and 3s", 9, {{7{8'd3}}, 8'd255}, 2000, 60000);
          case_capped = 1'b1;
        end
        default: begin
          set_case("weights 128:1:2, 5-slot", 4, 3, 0, 1, 2, 0, 128, 1, 2, 0, 1'b0, 2000, 20000);
          case_capped = 1'b1;
        end
      endcase
    end else begin
      case (c)
        0: set_case("port 0 at weight 0", 8, 4, 0, 4, 8, 12, 0, 1, 1, 1, 1'b1, 3000, 16000);
        1: set_case("class 2 at weight 0", 8, 4, 0, 5, 10, 15, 1, 1, 0, 1, 1'b0, 3000, 16000);
        2: set_case("equal port weights, 256 B", 16, 4, 0, 4, 8, 12, 1, 1, 1, 1, 1'b1, 3000, 16000);
        3: set_case("port weights 4:8:16:32", 16, 4, 0, 4, 8, 12, 4, 8, 16, 32, 1'b1, 3000, 16000);
        4:
        set_case("class weights 4:8:16:32", 16, 4, 0, 5, 10, 15, 4, 8, 16, 32, 1'b0, 3000, 30000);
        default:
        set_case("port weights 100:200:50:25, 64 B", 4, 4, 0, 4, 8, 12, 100, 200, 50, 25, 1'b1,
                 3000, 40000);
      endcase
    end
  endtask

  // Set the weights of the case and return its sources
  function automatic bit [NSRC-1:0] apply_case_weights();
    bit [NSRC-1:0] on = '0;
    int byte_at;
    vc_weight   = {8{8'd1}};
    port_weight = {4{8'd1}};
    for (int i = 0; i < case_count; i++) begin
      on = on | (NSRC'(1) << case_srcs[i]);
      if (case_by_port) begin
        byte_at = 8 * int'(2'(SRC_PORT >> (2 * case_srcs[i])));
        port_weight = (port_weight & ~(32'hFF << byte_at)) | (32'(case_weights[i]) << byte_at);
      end else begin
        byte_at   = 8 * int'(3'(SRC_VC >> (3 * case_srcs[i])));
        vc_weight = (vc_weight & ~(64'hFF << byte_at)) | (64'(case_weights[i]) << byte_at);
      end
    end
    return on;
  endfunction

  // Weighted shares of saturated sources, the link taking one flit every second cycle
  task automatic run_weight_suite();
    bit [NSRC-1:0] on;
    set_pools(64, 7552, 7552);
    ret_min = 20;
    ret_max = 40;
    valid_pct = 100;
    ready_mode = 1;
    ready_pct = 100;
    lc_up_toggle = 1'b0;
    weight_toggle = 1'b0;
    for (int c = 0; c < (SWITCH_BUILD ? 14 : 6); c++) begin
      pick_case(c);
      on = apply_case_weights();
      $display("tb_tx_packer: %s: VC weights %h, port weights %h, %0d-slot messages", case_name,
               vc_weight, port_weight, case_data_slots + 1);
      fixed_len = case_data_slots;
      set_traffic(MIX_FIXED, on);
      run_phase(case_name, case_warm, case_window);
      if (case_capped) check_capped(case_name, case_count, case_window);
      else check_weighted(case_name, case_count);
    end
    if (SWITCH_BUILD) begin
      run_stalled_vc("VC 2 credit held", 1'b0);
      run_stalled_vc("VC 2 stopped in mid-message", 1'b1);

      // Share a shared pool of 60 slots, with no reserved pools, by the weights
      set_pools(0, 60, 7552);
      set_case("weights 1:2:4, shared pool of 60", 15, 3, 0, 1, 2, 0, 1, 2, 4, 0, 1'b0, 2000,
               20000);
      on = apply_case_weights();
      $display("tb_tx_packer: %s: VC weights %h, %0d-slot messages", case_name, vc_weight,
               case_data_slots + 1);
      fixed_len = case_data_slots;
      set_traffic(MIX_FIXED, on);
      run_phase(case_name, case_warm, case_window);
      check_weighted(case_name, case_count, 1'b0);
      set_pools(64, 7552, 7552);
    end
    vc_weight   = {8{8'd1}};
    port_weight = {4{8'd1}};
  endtask

  // VC 0 at 255 with 17-slot messages, which its stream carries at three rows
  // in three cycles, beside seven VCs at 3. VC 0 must get what its stream
  // carries, the others the rest by weight.
  task automatic run_stream_limited();
    bit [NSRC-1:0] on;
    set_saturated();
    set_case_vcs("weights 255 and 3s, 17-slot", 16, {{7{8'd3}}, 8'd255}, 3000, 10000);
    on = apply_case_weights();
    $display("tb_tx_packer: %s: VC weights %h, 17-slot messages", case_name, vc_weight);
    fixed_len = case_data_slots;
    set_traffic(MIX_FIXED, on);
    run_phase(case_name, case_warm, case_window);
    check_capped(case_name, case_count, case_window);
    vc_weight = {8{8'd1}};
  endtask

  // VCs 0 to 3 at weights 1, 2, 1 and 4 with 16-slot messages, VC 2 stalled for
  // the whole window, either by its consumer (credit returns held, cap 200) or by
  // its source stopping after the first row of a message. VCs 0, 1 and 3 must
  // share what they carry as 1:2:4, and the link must stay at least 90% used.
  task automatic run_stalled_vc(input string name, input bit mid_message);
    int total = 0;
    int weights[3] = '{1, 2, 4};
    int srcs[3] = '{0, 1, 3};
    real share, want;
    set_case(name, 15, 3, 0, 1, 3, 0, 1, 2, 4, 0, 1'b0, 2000, 20000);
    vc_weight   = {{4{8'd1}}, 8'd4, 8'd1, 8'd2, 8'd1};
    port_weight = {4{8'd1}};
    $display("tb_tx_packer: %s: VC weights %h, 16-slot messages", name, vc_weight);
    fixed_len = 15;
    if (mid_message) stop_mid[2] = 1'b1;
    else begin
      ret_held[2] = 1'b1;
      cfg_vc_cap[13*2+:13] <= 13'd200;
    end
    set_traffic(MIX_FIXED, NSRC'('hF));
    run_phase(name, case_warm, case_window);
    cfg_vc_cap[13*2+:13] <= 13'd7552;
    for (int i = 0; i < 3; i++) total += stat_src_slots[srcs[i]];
    for (int i = 0; i < 3; i++) begin
      share = percent(stat_src_slots[srcs[i]], total);
      want  = 100.0 * weights[i] / 7.0;
      $display("tb_tx_packer: %s source %0d weight %0d: %0d slots, %0.2f%% of the others (%0.2f%%)",
               name, srcs[i], weights[i], stat_src_slots[srcs[i]], share, want);
      check(share >= want * 0.97 && share <= want * 1.03, $sformatf(
            "%s: source %0d share %0.2f%% is not within 3%% of %0.2f%%", name, srcs[i], share, want
            ));
    end
    $display("tb_tx_packer: %s: VC 2 got %0d slots; %0d payload slots in %0d link slots (%0.2f%%)",
             name, stat_src_slots[2], stat_slots, 15 * stat_ready, percent(stat_slots,
                                                                           15 * stat_ready));
    check(percent(stat_slots, 15 * stat_ready) >= 90.0, $sformatf(
          "%s: %0.2f%% of the link used, under 90%%", name, percent(stat_slots, 15 * stat_ready)));
  endtask

  // The first source of a capped case carries less than its weight share, because
  // one row a cycle is less than the link. It must get what its stream carries,
  // the others the rest in the ratio of their weights, and at least 90% of the
  // link must be used.
  task automatic check_capped(input string name, input int count, input int window);
    int rows = (case_data_slots + 1 + 7) / 8;
    int stream = window * (case_data_slots + 1) / rows;
    int weight_sum = 0;
    int rest = 0;
    int rest_weight = 0;
    real want, share;
    real used = percent(stat_slots, 15 * stat_ready);
    for (int i = 0; i < count; i++) weight_sum += case_weights[i];
    want = real'(15 * stat_ready) * real'(case_weights[0]) / real'(weight_sum);
    if (want > real'(stream)) want = real'(stream);
    $display("tb_tx_packer: %s source %0d: %0d slots, its stream carries %0d, expected %0.0f",
             name, case_srcs[0], stat_src_slots[case_srcs[0]], stream, want);
    check(real'(stat_src_slots[case_srcs[0]]) >= 0.97 * want, $sformatf(
          "%s: source %0d gets %0d slots, under 97%% of %0.0f",
          name,
          case_srcs[0],
          stat_src_slots[case_srcs[0]],
          want
          ));
    for (int i = 1; i < count; i++) begin
      rest += stat_src_slots[case_srcs[i]];
      rest_weight += case_weights[i];
    end
    for (int i = 1; i < count; i++) begin
      share = percent(stat_src_slots[case_srcs[i]], rest);
      want  = 100.0 * real'(case_weights[i]) / real'(rest_weight);
      $display("tb_tx_packer: %s source %0d weight %0d: %0d slots, %0.2f%% of the rest (%0.2f%%)",
               name, case_srcs[i], case_weights[i], stat_src_slots[case_srcs[i]], share, want);
      check(share >= want * 0.97 && share <= want * 1.03, $sformatf(
            "%s: source %0d share of the rest %0.2f%% is not within 3%% of %0.2f%%",
            name,
            case_srcs[i],
            share,
            want
            ));
    end
    $display("tb_tx_packer: %s: %0d payload slots in %0d link slots (%0.2f%%)", name, stat_slots,
             15 * stat_ready, used);
    check(used >= 90.0, $sformatf("%s: %0.2f%% of the link used, under 90%%", name, used));
  endtask

  // Saturated traffic and the settings of the weight cases
  task automatic set_saturated();
    set_pools(64, 7552, 7552);
    ret_min = 20;
    ret_max = 40;
    valid_pct = 100;
    ready_mode = 1;
    ready_pct = 100;
    lc_up_toggle = 1'b0;
    weight_toggle = 1'b0;
  endtask

  // Eight VCs of 10-slot messages at 255 and 3s, then at 1, 1, 1, 1 and 128, 128,
  // 128, 128 under the same traffic. The first window only sets the counters up.
  // The second starts 100 cycles after the change, once the messages granted at
  // the old weights have left the aligner and the open flit.
  task automatic run_weight_change();
    bit [NSRC-1:0] on;
    set_saturated();
    set_case_vcs("weights 255 and 3s", 9, {{7{8'd3}}, 8'd255}, 2000, 60000);
    on = apply_case_weights();
    fixed_len = case_data_slots;
    set_traffic(MIX_FIXED, on);
    $display("tb_tx_packer: %s: VC weights %h, 10-slot messages", case_name, vc_weight);
    measure_window(case_name, case_warm, case_window);
    for (int v = 0; v < NVC; v++)
      $display(
          "tb_tx_packer: %s: VC %0d got %0d slots", case_name, v, stat_src_slots[case_srcs[v]]
      );
    set_case_vcs("weights changed to 1s and 128s", 9, {{4{8'd128}}, {4{8'd1}}}, 100, 60000);
    void'(apply_case_weights());
    $display("tb_tx_packer: VC weights changed to %h at cycle %0d", vc_weight, cycle);
    measure_window(case_name, case_warm, case_window);
    check_weighted(case_name, case_count);
    drain(case_name);
  endtask

  // One-slot read requests on VC 0, charged their response size (2 to 17 slots),
  // beside one-slot write responses on VC 4, at equal weights. VC 4 must get at
  // least half of the charge, or else a message every cycle, which is all its
  // stream gives at one row a cycle.
  task automatic run_read_charge();
    int window = 40000;
    bit [NSRC-1:0] on = '0;
    int req_src = vc_source(0);
    int rsp_src = vc_source(4);
    real rsp_share, rsp_rate;
    set_saturated();
    vc_weight   = {8{8'd1}};
    port_weight = {4{8'd1}};
    for (int s = 0; s < NSRC; s++) mix[s] = MIX_FIXED;
    mix[req_src] = MIX_RD_REQ_ANY;
    mix[rsp_src] = MIX_WR_RSP;
    for (int s = 0; s < NSRC; s++) gen_on[s] = s == req_src || s == rsp_src;
    measure_window("read request charge", 2000, window);
    rsp_share = percent(stat_src_slots[rsp_src], stat_src_slots[req_src] + stat_src_slots[rsp_src]);
    rsp_rate = real'(stat_src_msgs[rsp_src]) / real'(window);
    $display(
        "tb_tx_packer: read request charge: VC 0 %0d messages charged %0d slots, VC 4 %0d messages charged %0d slots",
        stat_src_msgs[req_src], stat_src_slots[req_src], stat_src_msgs[rsp_src],
        stat_src_slots[rsp_src]);
    $display(
        "tb_tx_packer: read request charge: VC 4 has %0.2f%% of the charge and %0.3f messages a cycle",
        rsp_share, rsp_rate);
    $display(
        "tb_tx_packer: read request charge: sources held with a row waiting in %0d (VC 0) and %0d (VC 4) cycles",
        stat_src_held[req_src], stat_src_held[rsp_src]);
    check(rsp_share >= 0.97 * 50.0 || rsp_rate >= 0.97, $sformatf(
          "read request charge: VC 4 gets %0.2f%% of the charge and %0.3f messages a cycle, under half and under its stream",
          rsp_share,
          rsp_rate
          ));
    drain("read request charge");
  endtask

  // Share the carried slots by weighted max-min, each paced source held to what it
  // offers, and check every share within 3% of it and the link at least 90% used
  task automatic check_max_min(input string name, input int count, input int window);
    real offer[NVC];
    real alloc[NVC];
    bit fixed[NVC];
    real total = 0.0;
    real left, weight_left, fair, share, want;
    bit changed = 1'b1;
    for (int i = 0; i < count; i++) begin
      total += real'(stat_src_slots[case_srcs[i]]);
      offer[i] = real'(pace_rate[case_srcs[i]]) * real'(window) / 1000.0 *
          real'(paced_charge(case_srcs[i])) / real'(paced_slots(case_srcs[i]));
      fixed[i] = 1'b0;
    end
    while (changed) begin
      changed = 1'b0;
      left = total;
      weight_left = 0.0;
      for (int i = 0; i < count; i++) begin
        if (fixed[i]) left -= alloc[i];
        else weight_left += real'(case_weights[i]);
      end
      fair = left / weight_left;
      for (int i = 0; i < count; i++) begin
        alloc[i] = fixed[i] ? alloc[i] : fair * real'(case_weights[i]);
        if (!fixed[i] && pace_rate[case_srcs[i]] != 0 && offer[i] < alloc[i]) begin
          alloc[i] = offer[i];
          fixed[i] = 1'b1;
          changed  = 1'b1;
        end
      end
    end
    for (int i = 0; i < count; i++) begin
      share = percent(stat_src_slots[case_srcs[i]], int'(total));
      want  = 100.0 * alloc[i] / total;
      $display(
          "tb_tx_packer: %s source %0d weight %0d: %0d slots, share %0.2f%% (max-min share %0.2f%%)",
          name, case_srcs[i], case_weights[i], stat_src_slots[case_srcs[i]], share, want);
      check(share >= want * 0.97 && share <= want * 1.03, $sformatf(
            "%s: source %0d share %0.2f%% is not within 3%% of %0.2f%%",
            name,
            case_srcs[i],
            share,
            want
            ));
    end
    $display("tb_tx_packer: %s: %0d payload slots in %0d link slots (%0.2f%%)", name, stat_slots,
             15 * stat_ready, percent(stat_slots, 15 * stat_ready));
    check(percent(stat_slots, 15 * stat_ready) >= 90.0, $sformatf(
          "%s: %0.2f%% of the link used, under 90%%", name, percent(stat_slots, 15 * stat_ready)));
  endtask

  // Add a source of a VC to a fill case, with its data slots (-1 for one-slot
  // write responses) and its offer in slots per 1000 cycles (0 kept full)
  task automatic add_fill_source(input int v, input int weight, input int data_slots,
                                 input int rate);
    int s = vc_source(v);
    case_srcs[case_count] = s;
    case_weights[case_count] = weight;
    case_count++;
    vc_weight[8*v+:8] = 8'(weight);
    mix[s] = (data_slots < 0) ? MIX_WR_RSP : MIX_SIZED;
    src_len[s] = (data_slots < 0) ? 0 : data_slots;
    pace_rate[s] = rate;
    pace_acc[s] = 0;
    pace_due[s] = 0;
    gen_on[s] = 1'b1;
  endtask

  // Add a port of request VC 0 to a fill case, at a port weight, in the endpoint
  task automatic add_fill_port(input int p, input int weight, input int shape, input int data_slots,
                               input int rate);
    int s = 4 * p;
    case_srcs[case_count] = s;
    case_weights[case_count] = weight;
    case_count++;
    port_weight[8*p+:8] = 8'(weight);
    mix[s] = shape;
    src_len[s] = data_slots;
    pace_rate[s] = rate;
    pace_acc[s] = 0;
    pace_due[s] = 0;
    gen_on[s] = 1'b1;
  endtask

  // Fill cases of a source of one-slot messages at a high weight beside sources
  // of long messages. The credit returns one round trip of the channel after
  // the flit. The link must stay at least 90% used, and every share within 3%
  // of its weighted max-min share.
  localparam int FILL_FOUR = 0;
  localparam int FILL_TWO = 1;
  localparam int FILL_DRAW = 2;
  localparam int FILL_PORTS = 3;

  task automatic run_fill_case(input string name, input int shape, input int latency);
    set_saturated();
    ret_min = 2 * latency;
    ret_max = 2 * latency;
    vc_weight = {8{8'd1}};
    port_weight = {4{8'd1}};
    case_count = 0;
    for (int s = 0; s < NSRC; s++) begin
      gen_on[s] = 1'b0;
      pace_rate[s] = 0;
    end
    case (shape)
      // VC 4 at 62 offered 0.57 one-slot messages a cycle, beside four VCs
      FILL_FOUR: begin
        add_fill_source(4, 62, -1, 570);
        add_fill_source(1, 13, 16, 383);
        add_fill_source(0, 1, 10, 0);
        add_fill_source(6, 2, 8, 0);
        add_fill_source(2, 1, 3, 0);
      end
      // The same VC 4 beside two VCs at weight 1
      FILL_TWO: begin
        add_fill_source(4, 62, -1, 570);
        add_fill_source(0, 1, 10, 0);
        add_fill_source(2, 1, 3, 0);
      end
      // Eight VCs, VC 7 at 223 offered 0.25 one-slot messages a cycle
      FILL_DRAW: begin
        add_fill_source(0, 17, 9, 0);
        add_fill_source(1, 1, 11, 0);
        add_fill_source(2, 63, 2, 514);
        add_fill_source(3, 1, 4, 0);
        add_fill_source(4, 38, 11, 0);
        add_fill_source(5, 4, 15, 0);
        add_fill_source(6, 2, 10, 0);
        add_fill_source(7, 223, -1, 250);
      end
      // Port 0 at 62 offered 0.57 one-slot reads a cycle, beside three ports
      // that write one message every 4, 2 and 1 cycles
      default: begin
        add_fill_port(0, 62, MIX_RD_ONE, 0, 570);
        add_fill_port(1, 1, MIX_SIZED, 16, 4250);
        add_fill_port(2, 1, MIX_SIZED, 10, 5500);
        add_fill_port(3, 1, MIX_SIZED, 3, 4000);
      end
    endcase
    $display(
        "tb_tx_packer: %s: VC weights %h, port weights %h, credit back %0d cycles after the flit",
        name, vc_weight, port_weight, ret_min);
    measure_window(name, 4000, 30000);
    check_max_min(name, case_count, 30000);
    drain(name);
    for (int s = 0; s < NSRC; s++) pace_rate[s] = 0;
    vc_weight   = {8{8'd1}};
    port_weight = {4{8'd1}};
  endtask

  // Stop the credit returns of VC 2 while it sends 60 messages of 17 slots, lower
  // its cap below what it holds, keep the traffic going, then return the credits
  task automatic run_cap_lowered();
    int vc2_src = 2;
    int held;
    bit [NSRC-1:0] on = '0;
    set_pools(0, 7552, 7552);
    ret_min = 20;
    ret_max = 40;
    valid_pct = 100;
    ready_mode = 1;
    lc_up_toggle = 1'b0;
    weight_toggle = 1'b0;
    on[0] = 1'b1;
    on[vc2_src] = 1'b1;
    set_traffic(MIX_W17, on);
    ret_held[2] = 1'b1;
    $display("tb_tx_packer: phase cap lowered started at cycle %0d", cycle);
    while (used_sh[2] < 60 * 17 && cycle < WATCHDOG_CYCLES / 2) @(posedge clk);
    gen_on[vc2_src] = 1'b0;
    repeat (100) @(posedge clk);
    held = used_sh[2];
    cfg_vc_cap[13*2+:13] <= 13'd100;
    $display("tb_tx_packer: VC 2 holds %0d shared slots, cap lowered to 100 at cycle %0d", held,
             cycle);
    gen_on[vc2_src] = 1'b1;
    repeat (2000) @(posedge clk);
    check(used_sh[2] == held, $sformatf(
          "cap lowered: VC 2 took %0d more slots while over its cap", used_sh[2] - held));
    ret_held[2] = 1'b0;
    $display("tb_tx_packer: VC 2 credits returned at cycle %0d", cycle);
    run_phase("cap lowered", 0, 2000);
    check(delivered_msgs > 0, "cap lowered: nothing delivered");
  endtask

  // Stage corners of each source queue: a row stored ahead of the row before it,
  // a flush meeting such a row, a flush keeping an open message while four rows
  // are staged, a last row stored while a row ahead of it is still staged, and
  // two descriptors counted in one cycle
  int corner_early[NSRC];
  int corner_flush_early[NSRC];
  int corner_keep_full[NSRC];
  int corner_held_eom[NSRC];
  int corner_two_desc[NSRC];
  logic [NSRC-1:0] stage_full_open;

  for (genvar g = 0; g < NSRC; g++) begin : g_corner
    assign stage_full_open[g] = dut.g_srcq[g].u_srcq.st_count_q == 3'd4 &&
        dut.g_srcq[g].u_srcq.in_msg_q;
    always @(posedge clk) begin
      if (rst_n) begin
        if (!lc_flush && dut.g_srcq[g].u_srcq.second_stored && !dut.g_srcq[g].u_srcq.head_stored)
          corner_early[g]++;
        if (lc_flush && dut.g_srcq[g].u_srcq.second_stored && !dut.g_srcq[g].u_srcq.head_stored)
          corner_flush_early[g]++;
        if (lc_flush && dut.g_srcq[g].u_srcq.keep_open && dut.g_srcq[g].u_srcq.st_count_q == 3'd4)
          corner_keep_full[g]++;
        if (!lc_flush && dut.g_srcq[g].u_srcq.second_stored && !dut.g_srcq[g].u_srcq.head_stored &&
            dut.g_srcq[g].u_srcq.st_eom_q[dut.g_srcq[g].u_srcq.second_entry])
          corner_held_eom[g]++;
        if (!lc_flush && 32'(dut.g_srcq[g].u_srcq.desc_count_d) ==
            32'(dut.g_srcq[g].u_srcq.desc_count_q) - 32'(dut.g_srcq[g].u_srcq.desc_pop) + 2)
          corner_two_desc[g]++;
      end
    end
  end

  function automatic int corner_sum(input int counts[NSRC]);
    int total = 0;
    for (int s = 0; s < NSRC; s++) total += counts[s];
    return total;
  endfunction

  task automatic report_corners(input bit must_reach);
    int early = corner_sum(corner_early);
    int flush_early = corner_sum(corner_flush_early);
    int keep_full = corner_sum(corner_keep_full);
    int held_eom = corner_sum(corner_held_eom);
    int two_desc = corner_sum(corner_two_desc);
    $display(
        "tb_tx_packer: stage: %0d cycles with a row stored ahead of the row before it, %0d flushes meeting one",
        early, flush_early);
    $display("tb_tx_packer: stage: %0d flushes keeping an open message with four rows staged",
             keep_full);
    $display(
        "tb_tx_packer: stage: %0d cycles with a last row stored behind a staged row, %0d with two descriptors counted",
        held_eom, two_desc);
    if (must_reach) begin
      check(early > 0, "no row was stored ahead of the row before it: case not reached");
      check(flush_early > 0,
            "no flush met a row stored ahead of the row before it: case not reached");
      check(held_eom > 0, "no last row was stored behind a staged row: case not reached");
      check(two_desc > 0, "no cycle counted two descriptors: case not reached");
      if (KEEP_OPEN_MSG != 0)
        check(keep_full > 0,
              "no flush kept an open message with four rows staged: case not reached");
    end
  endtask

  // A source of 10-slot messages at a weight share above what its stream
  // carries, beside three busy sources of other VCs. Its share is then its
  // stream's rate, one row a cycle, so its queue must take rows at that rate
  // within the 3% that the shares allow.
  task automatic run_row_rate();
    bit [NSRC-1:0] on;
    real rate;
    set_pools(64, 7552, 7552);
    ret_min = 20;
    ret_max = 40;
    valid_pct = 100;
    ready_mode = 1;
    ready_pct = 100;
    lc_up_toggle = 1'b0;
    weight_toggle = 1'b0;
    set_case("row rate, 10-slot", 9, 4, 0, 1, 2, 3, 255, 1, 1, 1, 1'b0, 2000, 20000);
    on = apply_case_weights();
    $display("tb_tx_packer: %s: VC weights %h, %0d-slot messages", case_name, vc_weight,
             case_data_slots + 1);
    fixed_len = case_data_slots;
    set_traffic(MIX_FIXED, on);
    run_phase(case_name, case_warm, case_window);
    for (int i = 0; i < case_count; i++) begin
      $display(
          "tb_tx_packer: %s source %0d: %0d rows taken into its queue in %0d cycles (%0.3f a cycle)",
          case_name, case_srcs[i], stat_src_rows[case_srcs[i]], case_window,
          real'(stat_src_rows[case_srcs[i]]) / real'(case_window));
    end
    rate = real'(stat_src_rows[case_srcs[0]]) / real'(case_window);
    check(rate >= 0.97, $sformatf(
          "%s: source %0d takes %0.3f rows a cycle into its queue, under 97%% of one",
          case_name,
          case_srcs[0],
          rate
          ));
    vc_weight = {8{8'd1}};
  endtask

  int seed = 1;
  initial begin
    if ($value$plusargs("seed=%d", seed)) rng = rng ^ (64'(seed) * 64'h2545F4914F6CDD1D);
    if (rng == 0) rng = 1;
    $display("tb_tx_packer: seed %0d", seed);
    // Give the asynchronous reset an edge even where the simulator starts it low
    rst_n = 1'b1;
    for (int v = 0; v < NVC; v++) begin
      res_size[v]  = 64;
      cap_now[v]   = 7552;
      cap_prev[v]  = 7552;
      cap_prev2[v] = 7552;
    end
    running = 1'b1;
    do_reset(5);
    @(posedge clk);

    if ($test$plusargs("cap_lowered")) begin
      run_cap_lowered();
      $display("tb_tx_packer: %0d checks, %0d errors", checks, errors);
      if (errors > 0) $fatal(1);
      $finish;
    end

    if ($test$plusargs("row_rate")) begin
      run_row_rate();
      $display("tb_tx_packer: %0d checks, %0d errors", checks, errors);
      if (errors > 0) $fatal(1);
      $finish;
    end

    if ($test$plusargs("weight_change")) begin
      run_weight_change();
      $display("tb_tx_packer: %0d checks, %0d errors", checks, errors);
      if (errors > 0) $fatal(1);
      $finish;
    end

    if ($test$plusargs("read_charge")) begin
      run_read_charge();
      $display("tb_tx_packer: %0d checks, %0d errors", checks, errors);
      if (errors > 0) $fatal(1);
      $finish;
    end

    if ($test$plusargs("stream_limited")) begin
      run_stream_limited();
      $display("tb_tx_packer: %0d checks, %0d errors", checks, errors);
      if (errors > 0) $fatal(1);
      $finish;
    end

    if ($test$plusargs("fill")) begin
      run_fill_case("one-slot VC beside four", FILL_FOUR, 400);
      run_fill_case("one-slot VC beside two", FILL_TWO, 100);
      run_fill_case("paced draw of eight VCs", FILL_DRAW, 200);
      if (!SWITCH_BUILD) run_fill_case("one-slot port beside three", FILL_PORTS, 100);
      $display("tb_tx_packer: %0d checks, %0d errors", checks, errors);
      if (errors > 0) $fatal(1);
      $finish;
    end

    if ($test$plusargs("weights")) begin
      run_weight_suite();
      $display("tb_tx_packer: %0d checks, %0d errors", checks, errors);
      if (errors > 0) $fatal(1);
      $finish;
    end

    // Random traffic of every opcode and size against small pools
    set_pools(48, 120, 60);
    ret_min = 1;
    ret_max = 60;
    valid_pct = 70;
    ready_mode = 0;
    ready_pct = 60;
    lc_up_toggle = 1'b1;
    weight_toggle = 1'b1;
    set_traffic(MIX_RANDOM, {NSRC{1'b1}});
    run_phase("random", 0, 12000);
    weight_toggle = 1'b0;
    vc_weight = {8{8'd1}};
    port_weight = {4{8'd1}};

    // Two VCs with 17-slot messages against a shared pool of 20 slots
    set_pools(10, 20, 7552);
    ret_min   = 5;
    ret_max   = 40;
    valid_pct = 100;
    ready_pct = 100;
    set_traffic(MIX_W17, NSRC'('h3));
    run_phase("shared pool 20 slots", 0, 3000);
    $display("tb_tx_packer: shared pool 20 slots: peak use %0d slots", peak_sh);

    // Two ports on one VC near its reserved pool and its cap
    if (!SWITCH_BUILD) begin
      set_pools(34, 7552, 20);
      set_traffic(MIX_W17, NSRC'('h11));
      run_phase("reserved pool and cap", 0, 3000);
      $display(
          "tb_tx_packer: reserved pool and cap: VC 0 peak use %0d of 34 reserved, %0d of 20 cap",
          peak_res0, peak_cap0);
    end else begin
      $display("tb_tx_packer: phase reserved pool and cap skipped: one source per VC");
    end

    // Lone messages on an idle link, for the full path from the last row to the flit
    ready_pct = 100;
    valid_pct = 2;
    set_traffic(MIX_W64, NSRC'('h1));
    run_phase("lone messages", 0, 3000);
    $display("tb_tx_packer: lone 64 B write: %0d cycles from its last row to the flit taken",
             stat_lat_min);
    valid_pct = 100;

    // Every source streams 64 B writes at link rate
    set_pools(64, 7552, 7552);
    ret_min = 100;
    ret_max = 200;
    ready_mode = 1;
    set_traffic(MIX_W64, {NSRC{1'b1}});
    run_phase("streamed 64 B writes", 500, 6000);
    $display("tb_tx_packer: 64 B writes: %0d of %0d flits carry three messages (%0.2f%%)",
             stat_flits3, stat_flits, percent(stat_flits3, stat_flits));
    $display("tb_tx_packer: 64 B writes: %0d flits in %0d link slots (%0.2f%%)", stat_flits,
             stat_ready, percent(stat_flits, stat_ready));
    check(percent(stat_flits3, stat_flits) >= 95.0,
          "64 B writes pack three per flit in under 95% of flits");

    // Four sources of 64 B writes whose supply stops now and then, long enough for
    // the queues to run dry and the open flit to close, or for a few cycles only.
    // Flits are counted once the supply has been steady again for 200 cycles.
    $display("tb_tx_packer: phase 64 B writes with gaps started at cycle %0d", cycle);
    gap_flits  = 0;
    gap_flits3 = 0;
    gap_closed = partial_flits;
    for (int g = 0; g < 16; g++) begin
      for (int s = 0; s < NSRC; s++) gen_on[s] = 1'b0;
      repeat ((g % 2 == 0) ? rnd_range(60, 200) : rnd_range(1, 6)) @(posedge clk);
      for (int s = 0; s < 4; s++) gen_on[s] = 1'b1;
      repeat (200) @(posedge clk);
      stats_reset();
      stat_on = 1'b1;
      repeat (300) @(posedge clk);
      stat_on = 1'b0;
      gap_flits += stat_flits;
      gap_flits3 += stat_flits3;
    end
    drain("64 B writes with gaps");
    gap_closed = partial_flits - gap_closed;
    $display("tb_tx_packer: 64 B writes with gaps: %0d flits closed early at the gaps", gap_closed);
    $display(
        "tb_tx_packer: 64 B writes with gaps: %0d of %0d steady flits carry three messages (%0.2f%%)",
        gap_flits3, gap_flits, percent(gap_flits3, gap_flits));
    check(gap_closed > 0, "64 B writes with gaps: no flit closed early, case not reached");
    check(gap_flits > 0 && percent(gap_flits3, gap_flits) >= 95.0,
          "64 B writes after gaps pack three per flit in under 95% of flits");

    // One source alone with two full rows per message
    set_traffic(MIX_W16, NSRC'('h1));
    run_phase("one source", 500, 4000);
    $display("tb_tx_packer: one source: %0d payload slots in %0d link slots (%0.2f%%)", stat_slots,
             15 * stat_ready, percent(stat_slots, 15 * stat_ready));
    check(percent(stat_slots, 15 * stat_ready) >= 95.0, "one source streams under 95% of the link");

    // Random 64 to 256 B messages at link rate
    set_traffic(MIX_W64_256, {NSRC{1'b1}});
    run_phase("random 64-256 B", 500, 6000);
    $display("tb_tx_packer: 64-256 B: %0d of %0d payload slots used (%0.2f%%)", stat_slots,
             15 * stat_flits, percent(stat_slots, 15 * stat_flits));
    $display("tb_tx_packer: 64-256 B: %0d payload slots in %0d link slots (%0.2f%%)", stat_slots,
             15 * stat_ready, percent(stat_slots, 15 * stat_ready));
    check(percent(stat_slots, 15 * stat_flits) >= 90.0,
          "64-256 B messages use under 90% of payload slots");
    check(percent(stat_slots, 15 * stat_ready) >= 90.0,
          "64-256 B messages use under 90% of the link");

    // Reads and writes of 64 to 256 B in both directions, so that half of the
    // messages are single-slot requests or responses
    set_traffic(MIX_RD_WR, {NSRC{1'b1}});
    run_phase("reads and writes", 500, 6000);
    $display("tb_tx_packer: reads and writes: %0d payload slots in %0d link slots (%0.2f%%)",
             stat_slots, 15 * stat_ready, percent(stat_slots, 15 * stat_ready));
    check(percent(stat_slots, 15 * stat_ready) >= 90.0,
          "reads and writes use under 90% of the link");

    // Port weights 1:1:2:4 on one VC
    if (!SWITCH_BUILD) begin
      port_weight = {8'd4, 8'd2, 8'd1, 8'd1};
      set_traffic(MIX_W64_256, NSRC'('h1111));
      run_phase("port weights", 500, 20000);
      check_shares("port weights", 0, 4, 8, 12);
      port_weight = {4{8'd1}};
    end else begin
      $display("tb_tx_packer: phase port weights skipped: one source per VC");
    end

    // Class weights 1:1:2:4 on the request VCs
    vc_weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd4, 8'd2, 8'd1, 8'd1};
    set_traffic(MIX_W64_256, NSRC'('hF));
    run_phase("class weights", 500, 20000);
    check_shares("class weights", 0, 1, 2, 3);
    vc_weight = {8{8'd1}};

    // Read requests charged with their response size, so response data shares out
    if (!SWITCH_BUILD) begin
      port_weight = {8'd4, 8'd2, 8'd1, 8'd1};
      set_traffic(MIX_RD_REQ, NSRC'('h1111));
      run_phase("read request charges", 500, 12000);
      check_shares("read request charges", 0, 4, 8, 12);
      port_weight = {4{8'd1}};
    end else begin
      vc_weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd4, 8'd2, 8'd1, 8'd1};
      set_traffic(MIX_RD_REQ, NSRC'('hF));
      run_phase("read request charges", 500, 12000);
      check_shares("read request charges", 0, 1, 2, 3);
      vc_weight = {8{8'd1}};
    end

    // Weights rewritten while traffic runs, with no flush or drain between
    if (!SWITCH_BUILD) begin
      port_weight = {8'd4, 8'd2, 8'd1, 8'd1};
      set_traffic(MIX_W64_256, NSRC'('h1111));
      repeat (3000) @(posedge clk);
      port_weight = {8'd1, 8'd1, 8'd2, 8'd4};
      $display("tb_tx_packer: port weights changed to 4:2:1:1 at cycle %0d", cycle);
      run_phase("port weights changed", 500, 12000);
      check_shares("port weights changed", 12, 8, 4, 0);
      port_weight = {4{8'd1}};
    end
    vc_weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd4, 8'd2, 8'd1, 8'd1};
    set_traffic(MIX_W64_256, NSRC'('hF));
    repeat (3000) @(posedge clk);
    vc_weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd2, 8'd4};
    $display("tb_tx_packer: class weights changed to 4:2:1:1 at cycle %0d", cycle);
    run_phase("class weights changed", 500, 12000);
    check_shares("class weights changed", 3, 2, 1, 0);
    vc_weight = {8{8'd1}};

    // Flush and reset in mid-traffic
    set_pools(48, 200, 100);
    ret_min = 1;
    ret_max = 30;
    ready_mode = 0;
    ready_pct = 70;
    valid_pct = 80;
    for (int i = 0; i < 4; i++) begin
      set_traffic(MIX_RANDOM, {NSRC{1'b1}});
      repeat (rnd_range(50, 400)) @(posedge clk);
      if (i % 2 == 0) begin
        // Hold each source after the first row of a message, so that the flush
        // meets an open one
        for (int s = 0; s < NSRC; s++) stop_mid[s] = 1'b1;
        repeat (2) @(posedge clk);
        for (int t = 0; t < 2000 && !any_open_message(); t++) @(posedge clk);
        do_flush();
        for (int s = 0; s < NSRC; s++) stop_mid[s] = 1'b0;
      end else do_reset(rnd_range(1, 4));
      run_phase($sformatf("after %s %0d", (i % 2 == 0) ? "flush" : "reset", i), 0, 1500);
    end

    // Flush while a source holds four staged rows and the first rows of an open
    // message, every source streaming 17-slot messages
    set_pools(64, 7552, 7552);
    ret_min   = 1;
    ret_max   = 30;
    ready_pct = 100;
    valid_pct = 100;
    set_traffic(MIX_W17, {NSRC{1'b1}});
    for (int i = 0; i < 4; i++) begin
      for (int t = 0; t < 4000; t++) begin
        @(negedge clk);
        if (stage_full_open != '0) break;
      end
      $display("tb_tx_packer: flush with staged rows %b full behind an open message at cycle %0d",
               stage_full_open, cycle);
      do_flush();
      repeat (rnd_range(20, 200)) @(posedge clk);
    end
    run_phase("after flushes with four rows staged", 0, 1500);

    $display("tb_tx_packer: %0d messages accepted, %0d delivered, %0d debits, %0d partial flits",
             accepted_msgs, delivered_msgs, debits_seen, partial_flits);
    $display("tb_tx_packer: grant lead %0d rows, %0d messages kept open across a flush",
             GRANT_LEAD_ROWS, kept_msgs);
    if (KEEP_OPEN_MSG != 0)
      check(kept_msgs > 0, "no message was open at a flush: case not reached");
    report_corners(1'b1);
    $display("tb_tx_packer: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  end

endmodule
