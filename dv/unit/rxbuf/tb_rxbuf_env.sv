// Receive buffer test environment

module tb_rxbuf_env #(
    parameter int NCONS = 2,
    parameter int SEED_OFFSET = 0
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int NV = 8;
  localparam int RES_SIZE = 64;
  localparam int SH_SIZE = 7552;
  localparam int DEPTH = 16384;
  localparam int WATCHDOG = 200000;
  localparam int REQ_TIMEOUT = 3000;

  string name;
  initial name = $sformatf("env%0d", NCONS);

  // DUT
  logic rst_n;
  logic lc_flush;
  logic up_valid;
  logic [7:0] up_slot_valid;
  logic [23:0] up_slot_vc;
  logic [7:0] up_slot_pool;
  logic [7:0] up_slot_som;
  logic [7:0] up_slot_eom;
  logic [1023:0] up_slots;
  logic up_abort;
  logic [15:0] up_drop_mask;
  logic [63:0] up_drop_cnt;
  logic [15:0] rb_drop_valid;
  logic [79:0] rb_drop_cnt;
  logic rb_room_low;
  logic [7:0] rb_vc_avail;
  logic [NCONS-1:0] cn_req_valid;
  logic [NCONS*3-1:0] cn_req_vc;
  logic [NCONS-1:0] cn_req_ready;
  logic [NCONS-1:0] rb_rsp_valid;
  logic [NCONS*3-1:0] rb_rsp_vc;
  logic [NCONS*1024-1:0] rb_rsp_row;
  logic [NCONS*3-1:0] rb_rsp_first;
  logic [NCONS*4-1:0] rb_rsp_count;
  logic [NCONS-1:0] cn_free_valid;
  logic [NCONS*3-1:0] cn_free_vc;
  logic [NCONS-1:0] cn_free_pool;
  logic [NCONS*5-1:0] cn_free_cnt;
  logic ev_overflow;

  tbl_rxbuf #(
      .NCONS(NCONS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .up_valid     (up_valid),
      .up_slot_valid(up_slot_valid),
      .up_slot_vc   (up_slot_vc),
      .up_slot_pool (up_slot_pool),
      .up_slot_som  (up_slot_som),
      .up_slot_eom  (up_slot_eom),
      .up_slots     (up_slots),
      .up_abort     (up_abort),
      .up_drop_mask (up_drop_mask),
      .up_drop_cnt  (up_drop_cnt),
      .rb_drop_valid(rb_drop_valid),
      .rb_drop_cnt  (rb_drop_cnt),
      .rb_room_low  (rb_room_low),
      .rb_vc_avail  (rb_vc_avail),
      .cn_req_valid (cn_req_valid),
      .cn_req_vc    (cn_req_vc),
      .cn_req_ready (cn_req_ready),
      .rb_rsp_valid (rb_rsp_valid),
      .rb_rsp_vc    (rb_rsp_vc),
      .rb_rsp_row   (rb_rsp_row),
      .rb_rsp_first (rb_rsp_first),
      .rb_rsp_count (rb_rsp_count),
      .cn_free_valid(cn_free_valid),
      .cn_free_vc   (cn_free_vc),
      .cn_free_pool (cn_free_pool),
      .cn_free_cnt  (cn_free_cnt),
      .ev_overflow  (ev_overflow)
  );

  // Map each VC to its consumer group
  function automatic int group_of(int v);
    return (NCONS == 8) ? v : v / 4;
  endfunction

  // Reference model of the per-VC slot streams
  logic [127:0] st_data[NV][DEPTH];
  logic st_eom[NV][DEPTH];
  logic st_pool[NV][DEPTH];
  logic [4:0] st_len[NV][DEPTH];
  int wr_cnt[NV];
  int vis_cnt[NV];
  int rd_cnt[NV];
  int occ[NV][2];
  int occ_hist[4][NV][2];
  logic ev_hist[4];
  int epoch;
  longint cycle;
  bit flushed;
  int abort_pct;
  int ab_vc;
  int ab_pool;
  int stat_aborts;
  int exp_drop_cnt[16];
  bit flush_arm;
  bit flush_armed;
  int flush_waiting;
  logic [NCONS-1:0] req_waiting;

  // Reset and driver control
  bit drive_on;
  int rst_hold;
  bit reset_seen;
  bit was_reset;
  bit want_first_beat;

  // Message generator state
  bit gen_random;
  logic [7:0] gen_vc_mask;
  int gen_fill_pct;
  int gen_idle_pct;
  int gen_sh_limit;
  bit gen_par;
  bit gen_align;
  int m_vc;
  int m_rem;
  int m_len;
  int m_pool;

  // Expected responses, at most two in flight per group
  typedef struct {
    longint due;
    int vc;
    int first;
    int count;
    int start;
    int epoch;
    logic [1023:0] row;
  } rsp_t;
  rsp_t pend[NCONS][4];
  int pend_rd[NCONS];
  int pend_wr[NCONS];

  // Frees waiting to be sent, per group
  localparam int FQ = 4096;
  int fq_vc[NCONS][FQ];
  int fq_pool[NCONS][FQ];
  int fq_cnt[NCONS][FQ];
  int fq_rd[NCONS];
  int fq_wr[NCONS];

  // Sender's credit view, debited when a message starts
  int snd_used[NV][2];
  int snd_sh_total;

  // Statistics
  int stat_slots;
  int stat_rsp;
  int stat_wq_max;
  int stat_all_banks;
  int stat_all_banks_waiting;
  int stat_steal;
  int stat_full_contended;
  int stat_ev;
  int stat_tail_rsp;
  int stat_rows_max;
  int stat_rd_wr;
  int stat_wait_max;
  int stat_last_start;
  longint req_since[NCONS];

  // Random numbers from the testbench's own generator, so that a seed gives
  // the same run in every simulator
  logic [63:0] rng;

  function automatic int unsigned rnd32();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[63:32];
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd32() % 32'(hi - lo + 1));
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("%s cycle %0d: %s", name, cycle, msg);
  endtask

  task automatic check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // Slots become readable when the last slot of their message is written.
  // Once the row that holds the first slot of an open message is complete,
  // the whole slots ahead of it in that row wait with it.
  function automatic int unread(int v);
    int vis_end = vis_cnt[v];
    if (wr_cnt[v] > vis_cnt[v] && wr_cnt[v] >= (vis_cnt[v] / 8 + 1) * 8)
      vis_end = (vis_cnt[v] / 8) * 8;
    return (vis_end > rd_cnt[v]) ? vis_end - rd_cnt[v] : 0;
  endfunction

  task automatic model_flush();
    for (int v = 0; v < NV; v++) begin
      wr_cnt[v] = 0;
      vis_cnt[v] = 0;
      rd_cnt[v] = 0;
      occ[v][0] = 0;
      occ[v][1] = 0;
      snd_used[v][0] = 0;
      snd_used[v][1] = 0;
      for (int h = 0; h < 4; h++) begin
        occ_hist[h][v][0] = 0;
        occ_hist[h][v][1] = 0;
      end
    end
    for (int h = 0; h < 4; h++) ev_hist[h] = 1'b0;
    for (int g = 0; g < NCONS; g++) begin
      fq_rd[g] = 0;
      fq_wr[g] = 0;
    end
    snd_sh_total = 0;
    m_rem = 0;
    for (int i = 0; i < 16; i++) exp_drop_cnt[i] = 0;
    flushed = 1'b1;
    epoch++;
  endtask

  // Messages, placed contiguously in the slot stream. A script entry of
  // length 0 aligns the next message to slot 0 of a beat 1. Pool 2 lets the
  // credit check pick the pool, and 0 or 1 forces it.
  localparam int SQ = 4096;
  int scr_vc  [SQ];
  int scr_len [SQ];
  int scr_pool[SQ];
  int scr_rd;
  int scr_wr;


  task automatic script(int v, int len, int pool);
    scr_vc[scr_wr%SQ]   = v;
    scr_len[scr_wr%SQ]  = len;
    scr_pool[scr_wr%SQ] = pool;
    scr_wr++;
  endtask

  function automatic int rand_len();
    int r = rnd_range(0, 99);
    if (r < 30) return 1;
    if (r < 50) return 5;
    if (r < 60) return 19;
    return rnd_range(2, 19);
  endfunction

  // Pick a pool with credit, or -1
  function automatic int pick_pool(int v, int len);
    if (snd_used[v][0] + len <= RES_SIZE) return 0;
    if (snd_sh_total + len <= gen_sh_limit) return 1;
    return -1;
  endfunction

  function automatic void start_message(int v, int len, int pool);
    m_vc   = v;
    m_len  = len;
    m_rem  = len;
    m_pool = pool;
    snd_used[v][pool] += len;
    if (pool == 1) snd_sh_total += len;
  endfunction

  // Begin the next message, or leave the slot empty
  function automatic bit next_message();
    int v;
    int len;
    int pool;
    if (scr_rd != scr_wr) begin
      v = scr_vc[scr_rd%SQ];
      len = scr_len[scr_rd%SQ];
      pool = scr_pool[scr_rd%SQ];
      if (len == 0) begin
        gen_align = 1'b1;
        scr_rd++;
        return 1'b0;
      end
      if (pool == 2) pool = pick_pool(v, len);
      if (pool < 0) return 1'b0;
      scr_rd++;
      start_message(v, len, pool);
      return 1'b1;
    end
    if (!gen_random || gen_vc_mask == 8'd0) return 1'b0;
    if (rnd_range(0, 99) >= gen_fill_pct) return 1'b0;
    do v = rnd_range(0, NV - 1); while (!gen_vc_mask[v]);
    len  = rand_len();
    pool = pick_pool(v, len);
    if (pool < 0) return 1'b0;
    start_message(v, len, pool);
    stat_last_start = int'(cycle);
    return 1'b1;
  endfunction

  task automatic drive_beat();
    up_valid = 1'b0;
    up_abort = 1'b0;
    up_drop_mask = '0;
    up_slot_valid = '0;
    up_slot_vc = '0;
    up_slot_pool = '0;
    up_slot_som = '0;
    up_slot_eom = '0;
    for (int k = 0; k < 8; k++) up_slots[128*k+:128] = {rnd32(), rnd32(), rnd32(), rnd32()};
    if (m_rem == 0 && scr_rd == scr_wr && !gen_random) return;
    if (rnd_range(0, 99) < gen_idle_pct) return;
    up_valid = 1'b1;
    up_abort = 1'b0;
    up_drop_mask = '0;
    up_drop_cnt = '0;
    if (m_rem > 0 && m_rem < m_len && rnd_range(0, 99) < abort_pct) begin
      up_abort = 1'b1;
      ab_vc = m_vc;
      ab_pool = m_pool;
      m_rem = 0;
      stat_aborts++;
    end
    // Slots dropped by the unpacker, charged to random pairs
    if (rnd_range(0, 99) < abort_pct) begin
      for (int i = 0; i < 16; i++) begin
        if (rnd_range(0, 3) == 0) begin
          up_drop_mask[i] = 1'b1;
          up_drop_cnt[4*i+:4] = 4'(rnd_range(1, 8));
        end
      end
    end
    if (gen_align && !gen_par) begin
      gen_par = 1'b1;
      return;
    end
    gen_align = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (!gen_par && k == 0) continue;
      if (gen_align) break;
      if (m_rem == 0 && !next_message()) continue;
      up_slot_valid[k] = 1'b1;
      up_slot_vc[3*k+:3] = 3'(m_vc);
      up_slot_pool[k] = m_pool[0];
      up_slot_som[k] = (m_rem == m_len);
      up_slot_eom[k] = (m_rem == 1);
      up_slots[128*k+:128] = {8'(m_vc), 24'(m_len), 32'(m_rem), rnd32(), rnd32()};
      m_rem--;
    end
    gen_par = !gen_par;
  endtask

  // Consumers and frees
  int cons_pct[NV];
  int free_pct;
  logic [NCONS-1:0] acc_now;

  task automatic drive_consumers();
    for (int g = 0; g < NCONS; g++) begin
      int cand[8];
      int nc = 0;
      if (cn_req_valid[g] && !acc_now[g] && !flushed) continue;
      cn_req_valid[g] = 1'b0;
      for (int v = 0; v < NV; v++) begin
        if (group_of(v) == g && rb_vc_avail[v] && rnd_range(0, 99) < cons_pct[v]) begin
          cand[nc] = v;
          nc++;
        end
      end
      if (nc > 0) begin
        cn_req_valid[g]   = 1'b1;
        cn_req_vc[3*g+:3] = 3'(cand[rnd_range(0, nc-1)]);
      end
    end
    flushed = 1'b0;
    for (int g = 0; g < NCONS; g++) begin
      cn_free_valid[g] = 1'b0;
      if (fq_rd[g] != fq_wr[g] && rnd_range(0, 99) < free_pct) begin
        cn_free_valid[g] = 1'b1;
        cn_free_vc[3*g+:3] = 3'(fq_vc[g][fq_rd[g]%FQ]);
        cn_free_pool[g] = fq_pool[g][fq_rd[g]%FQ][0];
        cn_free_cnt[5*g+:5] = 5'(fq_cnt[g][fq_rd[g]%FQ]);
        fq_rd[g]++;
      end
    end
  endtask

  // Check the cycle that ends at this clock edge
  always @(posedge clk) begin
    cycle++;
    acc_now = cn_req_valid & cn_req_ready;
    if (cycle > longint'(WATCHDOG)) begin
      fail("watchdog expired");
      $fatal(1, "%s: cycle watchdog", name);
    end
    if (!reset_seen);
    else if (rst_n) begin
      if (was_reset && want_first_beat)
        check(up_valid && up_slot_valid != '0, "no beat in the first cycle after reset");
      was_reset = 1'b0;
      scoreboard();
    end else begin
      was_reset = 1'b1;
      check(cn_req_ready == '0 && rb_rsp_valid == '0 && rb_vc_avail == '0 && !ev_overflow,
            "outputs active in reset");
      model_flush();
      for (int g = 0; g < NCONS; g++) pend_rd[g] = pend_wr[g];
    end
  end

  task automatic scoreboard();
    int h3 = int'((cycle + 1) % 4);
    int h0 = int'(cycle % 4);
    bit ev_exp;

    // Availability, exact
    for (int v = 0; v < NV; v++) begin
      check(rb_vc_avail[v] == (unread(v) > 0), $sformatf(
            "rb_vc_avail[%0d]=%0d, unread %0d", v, rb_vc_avail[v], unread(v)));
    end

    // Responses due now
    for (int g = 0; g < NCONS; g++) begin
      bit due = (pend_rd[g] != pend_wr[g]) && (pend[g][pend_rd[g]%4].due == cycle);
      check(rb_rsp_valid[g] == due, $sformatf(
            "group %0d response valid %0d, expected %0d", g, rb_rsp_valid[g], due));
      if (rb_rsp_valid[g] && due) begin
        rsp_t e = pend[g][pend_rd[g]%4];
        pend_rd[g]++;
        stat_rsp++;
        check(
            rb_rsp_vc[3*g+:3] == 3'(e.vc) && rb_rsp_first[3*g+:3] == 3'(e.first) &&
              rb_rsp_count[4*g+:4] == 4'(e.count),
            $sformatf(
            "group %0d response vc/first/count %0d/%0d/%0d, expected %0d/%0d/%0d",
            g,
            rb_rsp_vc[3*g+:3],
            rb_rsp_first[3*g+:3],
            rb_rsp_count[4*g+:4],
            e.vc,
            e.first,
            e.count
            ));
        for (int p = e.first; p < e.first + e.count && p < 8; p++) begin
          check(rb_rsp_row[1024*g+128*p+:128] == e.row[128*p+:128], $sformatf(
                "group %0d VC %0d slot %0d of stream index %0d differs",
                g,
                e.vc,
                p,
                e.start + p - e.first
                ));
        end
        if (e.epoch == epoch) begin
          for (int i = e.start; i < e.start + e.count; i++) begin
            if (st_eom[e.vc][i%DEPTH]) begin
              fq_vc[g][fq_wr[g]%FQ]   = e.vc;
              fq_pool[g][fq_wr[g]%FQ] = int'(st_pool[e.vc][i%DEPTH]);
              fq_cnt[g][fq_wr[g]%FQ]  = int'(st_len[e.vc][i%DEPTH]);
              fq_wr[g]++;
            end
          end
        end
      end
    end

    // Occupancy and overflow, three cycles behind
    for (int v = 0; v < NV; v++) begin
      for (int p = 0; p < 2; p++) begin
        check(int'(dut.rb_occ[13*(2*v+p)+:13]) == (occ_hist[h3][v][p] & 32'h1fff), $sformatf(
              "occupancy VC %0d pool %0d is %0d, expected %0d",
              v,
              p,
              dut.rb_occ[13*(2*v+p)+:13],
              occ_hist[h3][v][p]
              ));
      end
    end
    check(ev_overflow == ev_hist[h3], $sformatf(
          "ev_overflow %0d, expected %0d", ev_overflow, ev_hist[h3]));
    if (ev_overflow) stat_ev++;

    // Write queue and bank figures
    if (int'(dut.rb_wq_count) > stat_wq_max) stat_wq_max = int'(dut.rb_wq_count);
    if (dut.rb_bank_wanted == 4'hf) begin
      stat_all_banks++;
      if (dut.rb_wq_valid) stat_all_banks_waiting++;
      if (dut.rb_wq_count == 4'd8) stat_full_contended++;
    end
    if (dut.rb_wr_en && dut.rb_wr_steal) stat_steal++;
    if (dut.rb_wr_en && |dut.rb_rd_en) stat_rd_wr++;
    begin
      int used = 1024;
      for (int b = 0; b < 4; b++) used -= int'(dut.rb_free_count[9*b+:9]);
      if (used > stat_rows_max) stat_rows_max = used;
    end

    // Accepted requests
    for (int g = 0; g < NCONS; g++) begin
      if (cn_req_valid[g] && !acc_now[g]) begin
        if (cycle - req_since[g] > longint'(REQ_TIMEOUT)) begin
          fail($sformatf("group %0d request waited %0d cycles", g, REQ_TIMEOUT));
          req_since[g] = cycle;
        end
      end else begin
        if (acc_now[g] && int'(cycle - req_since[g]) > stat_wait_max)
          stat_wait_max = int'(cycle - req_since[g]);
        req_since[g] = cycle + 1;
      end
      if (acc_now[g]) begin
        rsp_t e;
        int   v = int'(cn_req_vc[3*g+:3]);
        e.due = cycle + 2;
        e.vc = v;
        e.first = rd_cnt[v] % 8;
        e.count = 8 - e.first;
        if (unread(v) < e.count) e.count = unread(v);
        e.start = rd_cnt[v];
        e.epoch = epoch;
        e.row   = '0;
        for (int i = 0; i < e.count; i++)
        e.row[128*(e.first+i)+:128] = st_data[v][(e.start+i)%DEPTH];
        check(e.count > 0, $sformatf("group %0d accepted on VC %0d with no data", g, v));
        if (e.count > 0 && rd_cnt[v] + e.count == vis_cnt[v] && (rd_cnt[v] + e.count) % 8 != 0)
          stat_tail_rsp++;
        rd_cnt[v] += e.count;
        pend[g][pend_wr[g]%4] = e;
        pend_wr[g]++;
      end
    end

    // A flush drops the beat and frees of its cycle
    if (lc_flush) begin
      model_flush();
      return;
    end

    // Frees and the beat change occupancy
    ev_exp = 1'b0;
    for (int g = 0; g < NCONS; g++) begin
      if (cn_free_valid[g]) begin
        int v = int'(cn_free_vc[3*g+:3]);
        int p = int'(cn_free_pool[g]);
        occ[v][p] -= int'(cn_free_cnt[5*g+:5]);
        snd_used[v][p] -= int'(cn_free_cnt[5*g+:5]);
        if (p == 1) snd_sh_total -= int'(cn_free_cnt[5*g+:5]);
      end
    end
    // The dropped slots of the last beat, with the aborted slots added
    for (int i = 0; i < 16; i++) begin
      check(rb_drop_valid[i] == (exp_drop_cnt[i] != 0), $sformatf(
            "pair %0d: drop valid %0d, expected %0d slots", i, rb_drop_valid[i], exp_drop_cnt[i]));
      if (rb_drop_valid[i])
        check(int'(rb_drop_cnt[5*i+:5]) == exp_drop_cnt[i], $sformatf(
              "pair %0d: %0d slots dropped, expected %0d", i, rb_drop_cnt[5*i+:5], exp_drop_cnt[i]
              ));
      exp_drop_cnt[i] = 0;
      if (up_valid && up_drop_mask[i]) exp_drop_cnt[i] = int'(up_drop_cnt[4*i+:4]);
    end
    if (up_valid && up_abort) begin
      int sent = wr_cnt[ab_vc] - vis_cnt[ab_vc];
      occ[ab_vc][ab_pool] -= sent;
      snd_used[ab_vc][ab_pool] -= sent;
      if (ab_pool == 1) snd_sh_total -= sent;
      wr_cnt[ab_vc] = vis_cnt[ab_vc];
      exp_drop_cnt[2*ab_vc+ab_pool] += sent;
    end
    if (up_valid) begin
      bit got[NV][2];
      int sh;
      for (int v = 0; v < NV; v++) got[v] = '{0, 0};
      for (int k = 0; k < 8; k++) begin
        if (up_slot_valid[k]) begin
          int v = int'(up_slot_vc[3*k+:3]);
          int p = int'(up_slot_pool[k]);
          st_data[v][wr_cnt[v]%DEPTH] = up_slots[128*k+:128];
          st_eom[v][wr_cnt[v]%DEPTH]  = up_slot_eom[k];
          st_pool[v][wr_cnt[v]%DEPTH] = up_slot_pool[k];
          st_len[v][wr_cnt[v]%DEPTH]  = up_slots[128*k+96+:5];
          wr_cnt[v]++;
          if (up_slot_eom[k]) vis_cnt[v] = wr_cnt[v];
          occ[v][p]++;
          got[v][p] = 1'b1;
          stat_slots++;
        end
      end
      sh = 0;
      for (int v = 0; v < NV; v++) sh += occ[v][1];
      for (int v = 0; v < NV; v++) begin
        if (got[v][0] && occ[v][0] > RES_SIZE) ev_exp = 1'b1;
        if (got[v][1] && sh > SH_SIZE) ev_exp = 1'b1;
      end
    end
    for (int v = 0; v < NV; v++) begin
      occ_hist[h0][v][0] = occ[v][0];
      occ_hist[h0][v][1] = occ[v][1];
    end
    ev_hist[h0] = ev_exp;
  endtask

  // Drive on the falling edge. The driver also applies resets, so that the
  // first cycle after a reset can carry a beat.

  always @(negedge clk) begin
    if (drive_on) begin
      if (rst_hold > 0) begin
        rst_hold--;
        rst_n = 1'b0;
        up_valid = 1'b0;
        cn_req_valid = '0;
        cn_free_valid = '0;
      end else begin
        rst_n = 1'b1;
        req_waiting = cn_req_valid & ~acc_now;
        drive_beat();
        drive_consumers();
        // Flush right after a request was left waiting, and drop it in the
        // flush cycle as a consumer may
        if (lc_flush && flush_armed) begin
          lc_flush = 1'b0;
          flush_armed = 1'b0;
        end else if (flush_arm && req_waiting != '0) begin
          lc_flush = 1'b1;
          cn_req_valid = '0;
          flush_arm = 1'b0;
          flush_armed = 1'b1;
          flush_waiting++;
        end
      end
    end
  end

  // Test sequence
  task automatic set_consumers(int pct);
    for (int v = 0; v < NV; v++) cons_pct[v] = pct;
  endtask

  // The sequence waits on the falling edge, after the scoreboard has taken
  // the cycle
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit idle_all();
    for (int g = 0; g < NCONS; g++) begin
      if (pend_rd[g] != pend_wr[g] || fq_rd[g] != fq_wr[g] || cn_req_valid[g]) return 1'b0;
    end
    for (int v = 0; v < NV; v++)
    if (unread(v) != 0 || occ[v][0] != 0 || occ[v][1] != 0) return 1'b0;
    return (m_rem == 0 && scr_rd == scr_wr && rb_vc_avail == 8'd0);
  endfunction

  // Stop new messages and read everything back
  task automatic drain(string what);
    int n = 0;
    gen_random = 1'b0;
    set_consumers(100);
    free_pct = 100;
    while (!idle_all() && n < 20000) begin
      @(negedge clk);
      n++;
    end
    wait_cycles(4);
    check(idle_all(), $sformatf("%s: buffer did not drain", what));
    if (!idle_all()) begin
      for (int v = 0; v < NV; v++)
      $display(
          "%s:   VC %0d unread %0d occupancy %0d/%0d avail %0d",
          name,
          v,
          unread(
              v
          ),
          occ[v][0],
          occ[v][1],
          rb_vc_avail[v]
      );
      for (int g = 0; g < NCONS; g++)
      $display(
          "%s:   group %0d request %0d vc %0d, %0d responses due, %0d frees queued",
          name,
          g,
          cn_req_valid[g],
          cn_req_vc[3*g+:3],
          pend_wr[g] - pend_rd[g],
          fq_wr[g] - fq_rd[g]
      );
    end
    for (int v = 0; v < NV; v++)
      check(wr_cnt[v] == rd_cnt[v], $sformatf(
            "%s: VC %0d wrote %0d slots, read %0d", what, v, wr_cnt[v], rd_cnt[v]));
    $display("%s: %s drained after %0d cycles, %0d slots, %0d responses, queue max %0d", name,
             what, n, stat_slots, stat_rsp, stat_wq_max);
  endtask

  task automatic pulse_flush();
    @(negedge clk);
    lc_flush = 1'b1;
    @(negedge clk);
    lc_flush = 1'b0;
  endtask

  task automatic random_phase(string what, int n, int fill, int idle, int cons, int frees);
    gen_random   = 1'b1;
    gen_vc_mask  = 8'hff;
    gen_fill_pct = fill;
    gen_idle_pct = idle;
    set_consumers(cons);
    free_pct  = frees;
    abort_pct = 4;
    $display("%s: %s, %0d cycles", name, what, n);
    wait_cycles(n);
  endtask

  // Script one eight-row beat: fill every tail row to 7 slots, align to a
  // beat 1, then one 1-slot message on each of the eight VCs
  task automatic script_eight_rows();
    for (int v = 0; v < NV; v++) begin
      int len = (7 - (wr_cnt[v] % 8) + 8) % 8;
      if (len == 0) len = 8;
      script(v, len, 2);
    end
    script(0, 0, 2);
    for (int v = 0; v < NV; v++) script(v, 1, 2);
  endtask

  // Fill every tail row to 7 slots, then send one beat of eight 1-slot
  // messages on the eight VCs
  task automatic finding9_phase(int reps);
    int rd_wr0 = stat_rd_wr;
    abort_pct = 0;
    $display("%s: eight rows in one beat, %0d times, consumers reading", name, reps);
    gen_random   = 1'b1;
    gen_vc_mask  = 8'hff;
    gen_fill_pct = 100;
    gen_idle_pct = 0;
    set_consumers(0);
    wait_cycles(300);
    gen_random = 1'b0;
    set_consumers(50);
    free_pct = 100;
    for (int r = 0; r < reps; r++) begin
      while (m_rem != 0 || scr_rd != scr_wr) @(negedge clk);
      @(negedge clk);
      script_eight_rows();
      while (scr_rd != scr_wr) @(negedge clk);
      wait_cycles(2);
      wait_cycles(rnd_range(1, 12));
    end
    check(stat_wq_max == 8, $sformatf("write queue never held 8 rows (max %0d)", stat_wq_max));
    $display("%s: %0d cycles with a row write beside consumer reads", name, stat_rd_wr - rd_wr0);
  endtask

  task automatic flush_phase(int reps);
    $display("%s: flush under traffic, %0d times", name, reps);
    for (int r = 0; r < reps; r++) begin
      gen_random   = 1'b1;
      gen_vc_mask  = 8'hff;
      gen_fill_pct = 80;
      gen_idle_pct = 10;
      set_consumers(40);
      free_pct  = 70;
      abort_pct = 4;
      wait_cycles(rnd_range(100, 600));
      pulse_flush();
    end
  endtask

  // Flushes that come in the cycle after a request was left waiting
  task automatic flush_waiting_phase(int reps);
    $display("%s: flush after a waiting request, %0d times", name, reps);
    flush_waiting = 0;
    for (int r = 0; r < reps; r++) begin
      gen_random   = 1'b1;
      gen_vc_mask  = 8'hff;
      gen_fill_pct = 100;
      gen_idle_pct = 0;
      set_consumers(90);
      free_pct = 90;
      wait_cycles(rnd_range(100, 300));
      flush_arm = 1'b1;
      while (flush_arm || flush_armed) @(negedge clk);
    end
    check(flush_waiting == reps, $sformatf(
          "%0d of %0d flushes came after a waiting request", flush_waiting, reps));
  endtask

  // Overfill the reserved pool, then the shared pool, with nothing read.
  // These are deliberate protocol errors.
  task automatic overflow_phase();
    int ev0;
    abort_pct = 0;
    $display("%s: pool overflow", name);
    gen_random = 1'b0;
    set_consumers(0);
    ev0 = stat_ev;
    for (int i = 0; i < 5; i++) script(3, 15, 0);
    while (m_rem != 0 || scr_rd != scr_wr) @(negedge clk);
    wait_cycles(4);
    check(stat_ev > ev0, "reserved pool overflow not reported");
    ev0 = stat_ev;
    for (int i = 0; i < 398; i++) script(i % NV, 19, 1);
    while (m_rem != 0 || scr_rd != scr_wr) @(negedge clk);
    wait_cycles(4);
    check(stat_ev > ev0, "shared pool overflow not reported");
    pulse_flush();
    wait_cycles(4);
  endtask

  // Stall four streams with about 125 rows each, every stream in a bank of
  // its own. Release them while the other four VCs run at line rate.
  task automatic stalled_phase();
    int all0 = stat_all_banks_waiting;
    int steal0 = stat_steal;
    int full0 = stat_full_contended;
    abort_pct = 0;
    $display("%s: four stalled streams released under line-rate traffic", name);
    pulse_flush();
    gen_random = 1'b0;
    set_consumers(0);
    free_pct = 100;
    for (int i = 0; i < 4 * 125; i++) script(i % 4, 8, 2);
    while (m_rem != 0 || scr_rd != scr_wr) @(negedge clk);
    wait_cycles(20);
    gen_random   = 1'b1;
    gen_vc_mask  = 8'hf0;
    gen_fill_pct = 100;
    gen_idle_pct = 0;
    set_consumers(100);
    wait_cycles(40);

    // Meet the eight-row beat, and a full row right behind it, while every
    // bank is read
    gen_random = 1'b0;
    while (m_rem != 0) @(negedge clk);
    for (int r = 0; r < 6; r++) begin
      script_eight_rows();
      script(4 + r % 4, 8, 2);
      while (m_rem != 0 || scr_rd != scr_wr) @(negedge clk);
    end
    gen_random = 1'b1;
    wait_cycles(300);
    $display(
        "%s: all banks read in %0d cycles with a row waiting, %0d rows written by stealing, %0d cycles with the queue full",
        name, stat_all_banks_waiting - all0, stat_steal - steal0, stat_full_contended - full0);
    check(stat_full_contended - full0 > 0, "queue never full while every bank was read");
    check(stat_all_banks_waiting - all0 >= 100, $sformatf(
          "all four banks read with a row waiting in only %0d cycles", stat_all_banks_waiting - all0
          ));
  endtask

  // Reset in mid-traffic, with a beat in the first cycle after each reset
  task automatic reset_phase(int reps);
    $display("%s: reset under traffic, %0d times", name, reps);
    want_first_beat = 1'b1;
    for (int r = 0; r < reps; r++) begin
      gen_random   = 1'b1;
      gen_vc_mask  = 8'hff;
      gen_fill_pct = 90;
      gen_idle_pct = 0;
      set_consumers(40);
      free_pct = 70;
      wait_cycles(rnd_range(100, 500));
      @(negedge clk);
      rst_hold = rnd_range(1, 4);
      while (rst_hold > 0 || !rst_n) @(negedge clk);
    end
    want_first_beat = 1'b0;
  endtask

  // Send until the sender runs out of credit with nothing read, then read
  // everything back
  task automatic fill_phase();
    abort_pct = 0;
    $display("%s: fill to the credit limit", name);
    gen_random   = 1'b1;
    gen_vc_mask  = 8'hff;
    gen_fill_pct = 100;
    gen_idle_pct = 0;
    set_consumers(0);
    while (int'(cycle) - stat_last_start < 200) @(negedge clk);
    $display("%s: credit limit reached with %0d rows in use", name, stat_rows_max);
    check(stat_rows_max > 1000, $sformatf("only %0d rows in use at the credit limit", stat_rows_max
          ));
    gen_random = 1'b0;
    set_consumers(50);
    free_pct = 80;
    wait_cycles(1000);
  endtask

  string phase_name[8];

  initial begin
    int seed;
    done = 1'b0;
    checks = 0;
    errors = 0;
    epoch = 0;
    cycle = 0;
    drive_on = 1'b0;
    gen_random = 1'b0;
    gen_vc_mask = 8'hff;
    gen_fill_pct = 80;
    gen_idle_pct = 10;
    gen_sh_limit = SH_SIZE;
    gen_par = 1'b0;
    gen_align = 1'b0;
    m_rem = 0;
    m_len = 0;
    m_vc = 0;
    m_pool = 0;
    scr_rd = 0;
    scr_wr = 0;
    free_pct = 80;
    set_consumers(50);
    stat_slots = 0;
    stat_rsp = 0;
    stat_wq_max = 0;
    stat_all_banks = 0;
    stat_all_banks_waiting = 0;
    stat_steal = 0;
    stat_full_contended = 0;
    stat_ev = 0;
    stat_tail_rsp = 0;
    stat_rows_max = 0;
    stat_rd_wr = 0;
    stat_wait_max = 0;
    stat_last_start = 0;
    rst_hold = 0;
    flush_arm = 1'b0;
    flush_armed = 1'b0;
    flush_waiting = 0;
    abort_pct = 0;
    stat_aborts = 0;
    up_abort = 1'b0;
    up_drop_mask = '0;
    up_drop_cnt = '0;
    for (int g = 0; g < NCONS; g++) begin
      pend_rd[g]   = 0;
      pend_wr[g]   = 0;
      req_since[g] = 0;
    end
    model_flush();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'h9e3779b97f4a7c15 ^ (64'(seed) << 8) ^ 64'(SEED_OFFSET);
    void'(rnd32());

    reset_seen = 1'b0;
    was_reset = 1'b0;
    want_first_beat = 1'b0;
    rst_n = 1'b0;
    lc_flush = 1'b0;
    up_valid = 1'b0;
    up_slot_valid = '0;
    up_slot_vc = '0;
    up_slot_pool = '0;
    up_slot_som = '0;
    up_slot_eom = '0;
    up_slots = '0;
    cn_req_valid = '0;
    cn_req_vc = '0;
    cn_free_valid = '0;
    cn_free_vc = '0;
    cn_free_pool = '0;
    cn_free_cnt = '0;
    acc_now = '0;

    // Check outputs in reset from the first clock edge on. Reset is low from
    // time 0, when its edge can come before the flops are waiting for it.
    @(negedge clk);
    reset_seen = 1'b1;
    repeat (5) @(negedge clk);
    check(cn_req_ready == '0 && rb_rsp_valid == '0 && rb_vc_avail == '0 && !ev_overflow,
          "outputs active in reset");
    rst_n = 1'b1;
    drive_on = 1'b1;

    // Run each phase once and read everything back after it
    phase_name[0] = "random traffic";
    phase_name[1] = "eight-row beats";
    phase_name[2] = "flush under traffic";
    phase_name[3] = "reset under traffic";
    phase_name[4] = "fill to the credit limit";
    phase_name[5] = "pool overflow";
    phase_name[6] = "stalled streams";
    phase_name[7] = "final traffic";
    for (int phase = 0; phase < 8; phase++) begin
      case (phase)
        0: begin
          random_phase("random traffic, slow consumers", 3000, 80, 10, 30, 60);
          random_phase("random traffic, fast consumers", 3000, 90, 5, 90, 90);
        end
        1: finding9_phase(40);
        2: begin
          flush_phase(6);
          flush_waiting_phase(20);
        end
        3: reset_phase(4);
        4: fill_phase();
        5: overflow_phase();
        6: if (NCONS == 8) stalled_phase();
        default: random_phase("random traffic, bursty consumers", 3000, 100, 0, 70, 90);
      endcase
      drain(phase_name[phase]);
    end

    $display(
        "%s: %0d slots, %0d responses (%0d from the tail rows), queue max %0d, rows max %0d, longest request wait %0d cycles, %0d overflow events",
        name, stat_slots, stat_rsp, stat_tail_rsp, stat_wq_max, stat_rows_max, stat_wait_max,
        stat_ev);
    $display("%s: %0d messages aborted", name, stat_aborts);
    check(stat_aborts > 100, $sformatf("only %0d messages aborted", stat_aborts));
    // A queued row is written within 8 cycles, and round robin serves a
    // waiting group within NCONS grants of its bank, with at most one row
    // write taking the bank between two grants
    check(stat_wait_max <= 8 + 2 * NCONS, $sformatf(
          "a request waited %0d cycles, over %0d", stat_wait_max, 8 + 2 * NCONS));
    done = 1'b1;
  end

endmodule
