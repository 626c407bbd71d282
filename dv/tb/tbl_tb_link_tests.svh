// Credit view checks and directed link protocol tests

  localparam int LINK_HIST = 64;
  localparam int LINK_APPLY_LIMIT = 64;
  localparam int LINK_RESERVED = 64;
  localparam int LINK_SHARED = 7552;
  localparam int LINK_FLUSH_BOUND = 1024;
  localparam bit [11:0] LINK_REG_VC_CAP = 12'h040;
  localparam bit [11:0] LINK_REG_CNT_SYNC = 12'h110;
  localparam bit [11:0] LINK_REG_CNT_PROTOCOL = 12'h114;
  localparam bit [11:0] LINK_REG_INIT_QUIET = 12'h080;
  localparam int IRQ_SYNC = 4;

  // Events seen on one direction, indexed by the sending instance
  typedef struct {
    longint syncs;
    longint syncs_skipped;
    longint sync_lag_max;
    longint sync_pending;
    longint sync_after_credit;
    longint sync_free_next;
    longint sync_above_half;
    longint syncs_taken;
    longint syncs_rejected;
    longint apply_delay_max;
    longint credit_flits;
    longint credit_single;
    longint credit_fewest;
    longint init_ack_at_up;
    longint rx_init_open;
    longint rx_init_ack;
    longint old_init_after_release;
    longint old_linkup_after_release;
    longint ack_zero_after_first;
    longint quiet_checks;
  } link_stat_t;

  // A sync on its way to the tracker of the instance that receives it
  typedef struct {
    int        dir;
    longint    arrived;
    bit [12:0] value[16];
    bit [15:0] accept;
    bit [12:0] prior[16];
    bit [12:0] consumed[16];
  } link_apply_t;

  bit link_check = 1'b0;
  link_stat_t lstat[NUM_INST];
  link_apply_t link_apply_q[$];
  longint link_freed_hist[NUM_INST][16][LINK_HIST];
  longint link_reported[NUM_INST][16];
  bit [2:0] link_last_type[NUM_INST];
  bit link_tx_have[NUM_INST];
  bit [1023:0] link_tx_beat0[NUM_INST];
  bit link_rx_have[NUM_INST];
  bit [1023:0] link_rx_beat0[NUM_INST];
  longint link_release[NUM_INST];
  bit link_rst_q[NUM_INST];
  bit link_first_data[NUM_INST];

  // Monitor counters and channel counts by instance
  function automatic longint mon_freed(int inst, int q);
    if (inst == 0) return longint'(g_inst[0].u_ep.u_link.u_slot_mon.freed[q/2][q%2]);
    return longint'(g_inst[1].u_ep.u_link.u_slot_mon.freed[q/2][q%2]);
  endfunction

  function automatic longint mon_returned(int inst, int q);
    if (inst == 0) return longint'(g_inst[0].u_ep.u_link.u_slot_mon.returned[q/2][q%2]);
    return longint'(g_inst[1].u_ep.u_link.u_slot_mon.returned[q/2][q%2]);
  endfunction

  function automatic longint mon_vc_occ(int inst, int v);
    if (inst == 0) return longint'(g_inst[0].u_ep.u_link.u_slot_mon.vc_occ[v]);
    return longint'(g_inst[1].u_ep.u_link.u_slot_mon.vc_occ[v]);
  endfunction

  function automatic bit mon_up(int inst);
    if (inst == 0) return g_inst[0].u_ep.u_link.u_slot_mon.lc_up === 1'b1;
    return g_inst[1].u_ep.u_link.u_slot_mon.lc_up === 1'b1;
  endfunction

  function automatic bit mon_flush(int inst);
    if (inst == 0) return g_inst[0].u_ep.u_link.u_slot_mon.lc_flush === 1'b1;
    return g_inst[1].u_ep.u_link.u_slot_mon.lc_flush === 1'b1;
  endfunction

  function automatic longint chan_sent(int inst, int q);
    if (inst == 0) return g_inst[0].u_channel.sent_total[q];
    return g_inst[1].u_channel.sent_total[q];
  endfunction

  function automatic bit port_r_beat(int m);
    case (m)
      0: return g_inst[0].s_axi_rvalid[0] === 1'b1 && g_inst[0].s_axi_rready[0] === 1'b1;
      1: return g_inst[0].s_axi_rvalid[1] === 1'b1 && g_inst[0].s_axi_rready[1] === 1'b1;
      2: return g_inst[0].s_axi_rvalid[2] === 1'b1 && g_inst[0].s_axi_rready[2] === 1'b1;
      3: return g_inst[0].s_axi_rvalid[3] === 1'b1 && g_inst[0].s_axi_rready[3] === 1'b1;
      4: return g_inst[1].s_axi_rvalid[0] === 1'b1 && g_inst[1].s_axi_rready[0] === 1'b1;
      5: return g_inst[1].s_axi_rvalid[1] === 1'b1 && g_inst[1].s_axi_rready[1] === 1'b1;
      6: return g_inst[1].s_axi_rvalid[2] === 1'b1 && g_inst[1].s_axi_rready[2] === 1'b1;
      default: return g_inst[1].s_axi_rvalid[3] === 1'b1 && g_inst[1].s_axi_rready[3] === 1'b1;
    endcase
  endfunction

  function automatic bit link_credit_due(int inst);
    if (inst == 0) return g_inst[0].u_ep.u_link.cr_credit_due === 1'b1;
    return g_inst[1].u_ep.u_link.cr_credit_due === 1'b1;
  endfunction

  function automatic bit link_replay_active(int inst);
    if (inst == 0) return g_inst[0].u_ep.u_link.rp_replay_active === 1'b1;
    return g_inst[1].u_ep.u_link.rp_replay_active === 1'b1;
  endfunction

  // Commit choice of the cycle as the slot monitor sees it: the flit type, or -1 for no draw
  function automatic int mon_draw(int inst);
    if (inst == 0)
      return (g_inst[0].u_ep.u_link.u_slot_mon.cm_draw_valid === 1'b1) ?
          int'(g_inst[0].u_ep.u_link.u_slot_mon.cm_draw_type) : -1;
    return (g_inst[1].u_ep.u_link.u_slot_mon.cm_draw_valid === 1'b1) ?
        int'(g_inst[1].u_ep.u_link.u_slot_mon.cm_draw_type) : -1;
  endfunction

  // Flits each sender has drawn since its last sync, and the NAKs it has sent
  longint link_since_sync[NUM_INST] = '{default: 0};
  longint link_draws[NUM_INST] = '{default: 0};
  longint link_naks_sent[NUM_INST] = '{default: 0};
  longint link_nak_cycle[NUM_INST] = '{default: 0};

  always @(negedge clk) begin
    int kind;
    for (int i = 0; i < NUM_INST; i++) begin
      kind = mon_draw(i);
      if (rst_n[i] !== 1'b1 || mon_flush(i)) link_since_sync[i] = 0;
      else if (kind == 3) link_since_sync[i] = 0;
      else if (kind >= 0 && kind <= 2) link_since_sync[i]++;
      if (kind >= 0) link_draws[i]++;
    end
  end

  function automatic bit link_checking();
    return link_check && cycle >= credit_check_after;
  endfunction

  function automatic bit [12:0] sync_value(bit [2047:0] flit, int q);
    return (q < 8) ? flit[128+16*q+:13] : flit[256+16*(q-8)+:13];
  endfunction

  // Check a sync flit as it leaves: one sample of the sender's freed counts, never below what
  // its deltas reported already
  function automatic void link_tx_sync(int d, bit [2047:0] flit);
    longint sample, freed, unwrapped;
    bit match, pending;
    if (!link_checking()) begin
      for (int q = 0; q < 16; q++) begin
        freed = mon_freed(d, q);
        link_reported[d][q] = freed - longint'(13'(freed) - sync_value(flit, q));
      end
      lstat[d].syncs_skipped++;
      return;
    end
    lstat[d].syncs++;

    // Find the latest cycle whose freed counts are exactly the sync's values
    sample = -1;
    for (longint lag = 0; lag < LINK_HIST - 1 && lag <= cycle; lag++) begin
      match = 1'b1;
      for (int q = 0; q < 16 && match; q++)
      if (13'(link_freed_hist[d][q][(cycle-lag)%LINK_HIST]) != sync_value(flit, q)) match = 1'b0;
      if (match) begin
        sample = cycle - lag;
        break;
      end
    end
    if (sample < 0) begin
      fail($sformatf(
           "sync %0d->%0d carries counts that instance %0d's freed counts never held together in the last %0d cycles (VC 0: %0d and %0d, freed %0d and %0d)",
           d,
           1 - d,
           d,
           LINK_HIST,
           sync_value(
               flit, 0
           ),
           sync_value(
               flit, 1
           ),
           mon_freed(
               d, 0
           ),
           mon_freed(
               d, 1
           )
           ));
    end else begin
      if (cycle - sample > lstat[d].sync_lag_max) lstat[d].sync_lag_max = cycle - sample;
      for (int q = 0; q < 16; q++)
      if (sample < cycle && link_freed_hist[d][q][(sample+1)%LINK_HIST] !=
            link_freed_hist[d][q][sample%LINK_HIST]) begin
        lstat[d].sync_free_next++;
        break;
      end
    end

    // Compare with the counts reported so far
    pending = 1'b0;
    for (int q = 0; q < 16; q++) begin
      freed = mon_freed(d, q);
      unwrapped = freed - longint'(13'(freed) - sync_value(flit, q));
      if (unwrapped < link_reported[d][q])
        fail($sformatf(
             "sync %0d->%0d reports %0d freed on VC %0d pool %0d, below the %0d its deltas reported",
             d,
             1 - d,
             unwrapped,
             q / 2,
             q % 2,
             link_reported[d][q]
             ));
      if (unwrapped > link_reported[d][q]) pending = 1'b1;
      link_reported[d][q] = unwrapped;
    end
    if (pending) lstat[d].sync_pending++;
    if (link_last_type[d] == 3'd2) lstat[d].sync_after_credit++;
  endfunction

  // Follow the credit information of one sent flit
  function automatic void link_tx_flit(int d, bit [2047:0] flit);
    bit [ 2:0] kind;
    bit [12:0] field;
    int q, nonzero;
    kind = flit[2:0];
    if (kind == 3'd4) begin
      for (int k = 0; k < 16; k++) link_reported[d][k] = 0;
      link_first_data[d] = 1'b0;
      link_last_type[d]  = kind;
      return;
    end
    if (kind == 3'd1) link_first_data[d] = 1'b1;
    if (kind != 3'd3 && flit[5]) begin
      link_naks_sent[d]++;
      link_nak_cycle[d] = cycle;
    end

    // Deltas in slot 0 of data and idle flits
    if (kind == 3'd0 || kind == 3'd1) begin
      for (int f = 0; f < 2; f++) begin
        field = flit[32+13*f+:13];
        if (!field[0]) continue;
        q = 2 * int'(field[3:1]) + int'(field[4]);
        if (field[12:5] == 8'd0 && link_checking())
          fail($sformatf("flit %0d->%0d carries a credit update of zero slots", d, 1 - d));
        link_reported[d][q] += longint'(field[12:5]);
      end
    end

    // Counts of a credit flit, one per (VC, pool)
    if (kind == 3'd2) begin
      nonzero = 0;
      for (int k = 0; k < 16; k++) begin
        if (flit[128+8*k+:8] == 8'd0) continue;
        nonzero++;
        link_reported[d][k] += longint'(flit[128+8*k+:8]);
      end
      if (link_checking()) begin
        lstat[d].credit_flits++;
        if (nonzero == 1) lstat[d].credit_single++;
        if (nonzero < lstat[d].credit_fewest) lstat[d].credit_fewest = nonzero;
      end
    end
    if (kind == 3'd3) link_tx_sync(d, flit);

    // Nothing may be reported before it is freed
    if (link_checking())
      for (int k = 0; k < 16; k++)
      if (link_reported[d][k] > mon_freed(d, k))
        fail($sformatf(
             "instance %0d has reported %0d slots freed on VC %0d pool %0d, it freed %0d",
             d,
             link_reported[d][k],
             k / 2,
             k % 2,
             mon_freed(
                 d, k
             )
             ));
    link_last_type[d] = kind;
  endfunction

  // Follow one flit that arrives whole and intact at the instance that receives it
  function automatic void link_rx_flit(int d, bit [2047:0] flit);
    link_apply_t a;
    int r;
    bit [2:0] kind;
    bit fresh;
    r = 1 - d;
    if (flit[127:96] != flit_crc(flit)) return;
    kind  = flit[2:0];
    fresh = cycle <= link_release[r] + longint'(ccfg[d].latency);
    if (kind == 3'd4) begin
      if (flit[4]) lstat[d].rx_init_ack++;
      else lstat[d].rx_init_open++;
      if (flit[4] && mon_up(r)) lstat[d].init_ack_at_up++;
      if (fresh) lstat[d].old_init_after_release++;
    end else if (flit[3] && fresh && !mon_up(r)) begin
      lstat[d].old_linkup_after_release++;
    end
    if ((kind == 3'd0 || kind == 3'd1 || kind == 3'd2) && flit[3] && flit[27:18] == 10'd0 &&
        link_first_data[r])
      lstat[d].ack_zero_after_first++;
    if (kind != 3'd3 || !link_checking()) return;

    // Predict the accept rule from the tracker's count and the slots sent so far
    a.dir = d;
    a.arrived = cycle;
    for (int q = 0; q < 16; q++) begin
      a.value[q] = sync_value(flit, q);
      a.prior[q] = 13'(mon_returned(r, q));
      a.consumed[q] = credit_sent[r][q];
      a.accept[q] = (a.value[q] - a.prior[q]) <= (a.consumed[q] - a.prior[q]);
      if (a.accept[q] && (a.consumed[q] - a.prior[q]) > 13'd4096 && a.value[q] != a.prior[q])
        lstat[d].sync_above_half++;
    end
    link_apply_q.push_back(a);
  endfunction

  // Sample the counters, follow the flits on both sides of each channel, and check that the
  // tracker applies each sync
  always @(posedge clk) begin
    bit taken;
    link_apply_t a;
    for (int i = 0; i < NUM_INST; i++) begin
      if (link_check)
        for (int q = 0; q < 16; q++) link_freed_hist[i][q][cycle%LINK_HIST] = mon_freed(i, q);
      if (rst_n[i] === 1'b1 && !link_rst_q[i]) link_release[i] = cycle;
      link_rst_q[i] = rst_n[i] === 1'b1;
    end
    for (int d = 0; d < NUM_INST; d++) begin
      if (rst_n[d] !== 1'b1) link_tx_have[d] = 1'b0;
      else if (tx_valid[d] === 1'b1 && tx_ready[d] === 1'b1) begin
        if (tx_sof[d]) begin
          link_tx_have[d]  = 1'b1;
          link_tx_beat0[d] = tx_data[d];
        end else if (link_tx_have[d]) begin
          link_tx_have[d] = 1'b0;
          link_tx_flit(d, {tx_data[d], link_tx_beat0[d]});
        end
      end
      if (rst_n[1-d] !== 1'b1 || !link_check) link_rx_have[d] = 1'b0;
      else if (rx_valid[d] === 1'b1) begin
        if (rx_sof[d]) begin
          link_rx_have[d]  = 1'b1;
          link_rx_beat0[d] = rx_data[d];
        end else if (link_rx_have[d]) begin
          link_rx_have[d] = 1'b0;
          link_rx_flit(d, {rx_data[d], link_rx_beat0[d]});
        end
      end
    end

    // A taken sync sets the tracker's count of every accepted value exactly
    for (int k = 0; k < link_apply_q.size(); k++) begin
      a = link_apply_q[k];
      if (!link_checking()) begin
        link_apply_q.delete(k);
        k--;
        continue;
      end
      taken = 1'b1;
      for (int q = 0; q < 16; q++) begin
        if (a.accept[q] && 13'(mon_returned(1 - a.dir, q)) != a.value[q]) taken = 1'b0;
        if (!a.accept[q] && 13'(mon_returned(1 - a.dir, q)) == a.value[q]) taken = 1'b0;
      end
      if (taken) begin
        lstat[a.dir].syncs_taken++;
        for (int q = 0; q < 16; q++) if (!a.accept[q]) lstat[a.dir].syncs_rejected++;
        if (cycle - a.arrived > lstat[a.dir].apply_delay_max)
          lstat[a.dir].apply_delay_max = cycle - a.arrived;
        link_apply_q.delete(k);
        k--;
      end else if (cycle - a.arrived > LINK_APPLY_LIMIT) begin
        fail($sformatf(
             "sync %0d->%0d arrived at cycle %0d and instance %0d's credit counts never matched it within %0d cycles (VC 0: sync %0d and %0d, returned %0d and %0d, accept %b)",
             a.dir,
             1 - a.dir,
             a.arrived,
             1 - a.dir,
             LINK_APPLY_LIMIT,
             a.value[0],
             a.value[1],
             mon_returned(
                 1 - a.dir, 0
             ),
             mon_returned(
                 1 - a.dir, 1
             ),
             a.accept
             ));
        link_apply_q.delete(k);
        k--;
      end
    end
  end

  function automatic void link_check_start();
    for (int d = 0; d < NUM_INST; d++) begin
      lstat[d] = '{default: 0};
      lstat[d].credit_fewest = 16;
    end
    link_apply_q.delete();
    link_check = 1'b1;
  endfunction

  // With traffic stopped and every slot freed, each sender's view of every (VC, pool) must equal
  // the free space of its peer's receive buffer
  task automatic link_quiet_check(string label);
    bit [31:0] interval;
    longint sent, freed, returned, held, view, free_slots, size;
    int wait_for;
    apb_read(0, REG_SYNC_INTERVAL, interval);
    wait_for = 4 * int'(interval[15:0]) + 2 * (ccfg[0].latency + ccfg[1].latency) + 500;
    $display("[cycle %0d] %s: quiet point, waiting %0d cycles for the last credits and syncs",
             cycle, label, wait_for);
    wait_cycles(wait_for);
    for (int r = 0; r < NUM_INST; r++) begin
      int s;
      s = 1 - r;
      for (int v = 0; v < 8; v++) begin
        held = 0;
        for (int p = 0; p < 2; p++) begin
          sent = chan_sent(s, 2 * v + p);
          freed = mon_freed(r, 2 * v + p);
          returned = mon_returned(s, 2 * v + p);
          size = (p == 0) ? LINK_RESERVED : LINK_SHARED;
          view = size - (sent - returned);
          free_slots = size - (sent - freed);
          held += sent - freed;
          if (view != free_slots || returned != freed)
            fail($sformatf(
                 "%s: instance %0d sees %0d free slots on VC %0d pool %0d of instance %0d, which has %0d free (sent %0d, freed %0d, returned %0d)",
                 label,
                 s,
                 view,
                 v,
                 p,
                 r,
                 free_slots,
                 sent,
                 freed,
                 returned
                 ));
        end
        if (held != mon_vc_occ(r, v) || held != 0)
          fail($sformatf(
               "%s: instance %0d holds %0d slots on VC %0d at the quiet point, %0d sent and not freed",
               label,
               r,
               mon_vc_occ(
                   r, v
               ),
               v,
               held
               ));
      end
      lstat[s].quiet_checks++;
    end
    $display(
        "FIGURE %s quiet point: every sender's view of the 16 (VC, pool) pairs equals its peer's free slots",
        label);
  endtask

  // Print what the sync checks saw on each direction
  function automatic void link_report(string label);
    for (int d = 0; d < NUM_INST; d++) begin
      $display(
          "FIGURE %s syncs %0d->%0d: %0d checked (%0d before the checks), %0d taken, %0d values rejected, sample up to %0d cycles before the flit, applied up to %0d cycles after arrival",
          label, d, 1 - d, lstat[d].syncs, lstat[d].syncs_skipped, lstat[d].syncs_taken,
          lstat[d].syncs_rejected, lstat[d].sync_lag_max, lstat[d].apply_delay_max);
      $display(
          "FIGURE %s syncs %0d->%0d: %0d with deltas pending, %0d right behind a credit flit, %0d with a free in the cycle after the sample, %0d above half range; %0d credit flits, %0d with one pair, fewest pairs %0d",
          label, d, 1 - d, lstat[d].sync_pending, lstat[d].sync_after_credit,
          lstat[d].sync_free_next, lstat[d].sync_above_half, lstat[d].credit_flits,
          lstat[d].credit_single, lstat[d].credit_fewest);
      $display(
          "FIGURE %s init %0d->%0d: %0d open and %0d acked init flits received, %0d acked while up, %0d init and %0d link-up flits of the old state after a release, %0d acks of 0 after the first data flit",
          label, d, 1 - d, lstat[d].rx_init_open, lstat[d].rx_init_ack, lstat[d].init_ack_at_up,
          lstat[d].old_init_after_release, lstat[d].old_linkup_after_release,
          lstat[d].ack_zero_after_first);
    end
  endfunction

  // Every sync on a checked direction must have been taken or rejected
  function automatic void link_sync_totals(string label, bit need_syncs);
    for (int d = 0; d < NUM_INST; d++)
    if (need_syncs && lstat[d].syncs_taken == 0)
      fail($sformatf("%s: no sync %0d->%0d was checked and taken", label, d, 1 - d));
  endfunction

  // Flush rule: every transaction whose pieces had all been sent at the flush ends within the
  // bound. The pieces a port has not sent are held for the next session, and a burst's pieces
  // are sent in the order its port took the bursts, so the bursts not yet sent whole are the
  // newest it took.
  bit tmo_any = 1'b0;
  bit tmo_watch[NUM_MASTER];
  longint tmo_flush_at[NUM_MASTER];
  longint tmo_beats[NUM_MASTER];
  longint tmo_worst[NUM_MASTER];
  int tmo_held_rd[NUM_MASTER];
  int tmo_held_wr[NUM_MASTER];

  // Bursts each port has taken, and those whose last piece it has sent or ended unsent
  longint port_ar_taken[NUM_MASTER] = '{default: 0};
  longint port_aw_taken[NUM_MASTER] = '{default: 0};
  longint port_rd_sent[NUM_MASTER] = '{default: 0};
  longint port_wr_sent[NUM_MASTER] = '{default: 0};

  for (genvar i = 0; i < NUM_INST; i++) begin : g_port_sent
    for (genvar p = 0; p < NUM_PORT; p++) begin : g_port
      always @(posedge clk) begin
        if (g_inst[i].s_axi_arvalid[p] === 1'b1 && g_inst[i].s_axi_arready[p] === 1'b1)
          port_ar_taken[i*NUM_PORT+p]++;
        if (g_inst[i].s_axi_awvalid[p] === 1'b1 && g_inst[i].s_axi_awready[p] === 1'b1)
          port_aw_taken[i*NUM_PORT+p]++;
        if (g_inst[i].u_ep.u_axi_out.g_port[p].u_port.rt_alloc_valid === 1'b1 &&
            g_inst[i].u_ep.u_axi_out.g_port[p].u_port.pc_last === 1'b1)
          port_rd_sent[i*NUM_PORT+p]++;
        if (g_inst[i].u_ep.u_axi_out.g_port[p].u_port.wt_alloc_valid === 1'b1 &&
            g_inst[i].u_ep.u_axi_out.g_port[p].u_port.wp_last === 1'b1)
          port_wr_sent[i*NUM_PORT+p]++;
      end
    end
  end

  // Start the flush watch of a port, with its bursts not yet sent whole held out
  function automatic void watch_flush(int m, longint flush_at);
    tmo_flush_at[m] = flush_at;
    tmo_beats[m] = 0;
    tmo_held_rd[m] = int'(port_ar_taken[m] - port_rd_sent[m]);
    tmo_held_wr[m] = int'(port_aw_taken[m] - port_wr_sent[m]);
    tmo_watch[m] = 1'b1;
    tmo_any = 1'b1;
  endfunction

  // Count a port's requests taken before the flush and still open, beyond those held
  function automatic int flush_covered_open(int m, longint flush_at);
    int reads = 0, writes = 0;
    for (int k = m * NUM_ID; k < (m + 1) * NUM_ID; k++) begin
      foreach (wr_pend[k][j])
      if (wr_pend[k][j].accepted && longint'(wr_pend[k][j].accept_cycle) < flush_at) writes++;
      foreach (rd_pend[k][j])
      if (rd_pend[k][j].accepted && longint'(rd_pend[k][j].accept_cycle) < flush_at) reads++;
    end
    return ((reads > tmo_held_rd[m]) ? reads - tmo_held_rd[m] : 0) +
        ((writes > tmo_held_wr[m]) ? writes - tmo_held_wr[m] : 0);
  endfunction

  // Let the newest requests of a port, which it had not sent whole at the flush, end either way
  // in the next session. Return how many of them were marked to end with SLVERR.
  function automatic int release_held(int m, longint flush_at);
    int released = 0;
    for (int w = 0; w < 2; w++) begin
      longint order[$];
      int held;
      held = (w == 0) ? tmo_held_rd[m] : tmo_held_wr[m];

      // Order by the cycle each request was taken, one a cycle on each address channel
      for (int k = m * NUM_ID; k < (m + 1) * NUM_ID; k++) begin
        if (w == 0) begin
          foreach (rd_pend[k][j])
          if (rd_pend[k][j].accepted && longint'(rd_pend[k][j].accept_cycle) < flush_at)
            order.push_back(longint'(rd_pend[k][j].accept_cycle));
        end else begin
          foreach (wr_pend[k][j])
          if (wr_pend[k][j].accepted && longint'(wr_pend[k][j].accept_cycle) < flush_at)
            order.push_back(longint'(wr_pend[k][j].accept_cycle));
        end
      end
      order.rsort();
      while (order.size() > held) void'(order.pop_back());

      // Release the newest of them
      for (int k = m * NUM_ID; k < (m + 1) * NUM_ID; k++) begin
        if (w == 0) begin
          foreach (rd_pend[k][j]) begin
            longint taken_at;
            taken_at = longint'(rd_pend[k][j].accept_cycle);
            if (!rd_pend[k][j].accepted || taken_at >= flush_at || !(taken_at inside {order}))
              continue;
            if (rd_pend[k][j].all_slverr) released++;
            rd_pend[k][j].all_slverr = 1'b0;
            rd_pend[k][j].may_fail = 1'b1;
          end
        end else begin
          foreach (wr_pend[k][j]) begin
            longint taken_at;
            taken_at = longint'(wr_pend[k][j].accept_cycle);
            if (!wr_pend[k][j].accepted || taken_at >= flush_at || !(taken_at inside {order}))
              continue;
            if (wr_pend[k][j].all_slverr) released++;
            wr_pend[k][j].all_slverr = 1'b0;
            wr_pend[k][j].may_fail = 1'b1;
          end
        end
      end
    end
    return released;
  endfunction

  always @(negedge clk) begin
    for (int m = 0; m < NUM_MASTER && tmo_any; m++) begin
      if (!tmo_watch[m]) continue;
      if (port_r_beat(m)) tmo_beats[m]++;
      if (flush_covered_open(m, tmo_flush_at[m]) == 0) begin
        tmo_watch[m] = 1'b0;
        tmo_worst[m] = cycle - tmo_flush_at[m];
        $display(
            "[cycle %0d] master %0d: every transaction outstanding at the flush ended after %0d cycles, %0d R beats returned since",
            cycle, m, tmo_worst[m], tmo_beats[m]);
        if (tmo_worst[m] > LINK_FLUSH_BOUND + tmo_beats[m])
          fail($sformatf(
               "master %0d: transactions outstanding at the flush took %0d cycles to end, the bound is %0d + %0d R beats",
               m,
               tmo_worst[m],
               LINK_FLUSH_BOUND,
               tmo_beats[m]
               ));
      end else if (cycle - tmo_flush_at[m] > LINK_FLUSH_BOUND + tmo_beats[m]) begin
        tmo_watch[m] = 1'b0;
        tmo_worst[m] = cycle - tmo_flush_at[m];
        fail($sformatf(
             "master %0d: %0d transactions sent whole before the flush still open %0d cycles after it, with %0d R beats returned (%0d reads and %0d writes not sent whole held out)",
             m,
             flush_covered_open(
                 m, tmo_flush_at[m]
             ),
             tmo_worst[m],
             tmo_beats[m],
             tmo_held_rd[m],
             tmo_held_wr[m]
             ));
        void'(taken_before(m, tmo_flush_at[m], 1'b1));
      end
    end
  end

  // Start the checks, then random traffic until the case is reached
  task automatic link_case_start(int per_port);
    reset_both(20);
    bring_up();
    link_check_start();
    start_credit_watch();
    set_all(MODE_RANDOM, per_port);
  endtask

  task automatic link_case_end(string label, bit lossless);
    final_checks(lossless);
    link_quiet_check(label);
    credit_watch = 1'b0;
    link_report(label);
    link_sync_totals(label, 1'b1);
    report_transactions();
  endtask

  function automatic void case_needs(string what, longint count);
    $display("FIGURE %s: %s: %0d", test_name, what, count);
    if (count == 0) fail($sformatf("%s never happened: corner not reached", what));
  endfunction

  localparam int LINK_ENDLESS = 1 << 24;

  // Stop each requester once it has issued its share, or at once if it has
  function automatic void link_stop_traffic(int per_port);
    for (int m = 0; m < NUM_MASTER; m++)
    mcfg[m].target = (mstat[m].generated < per_port) ? per_port : mstat[m].generated;
  endfunction

  // Longest PCS hold while a sync may wait in the commit stage, which must still leave within the
  // 64 cycles of freed counts that the sync check keeps
  localparam int LINK_HOLD_LIMIT = 48;

  // Hold the PCS of sender d until a credit flit is due, with SYNC_INTERVAL one above the flits it
  // has drawn since its last sync. The first flit drawn after the release is then the credit
  // flit, and the next one a sync.
  task automatic aim_sync_behind_credit(int d, int interval, output bit aimed);
    longint since, draws;
    int waited;
    @(negedge clk);
    pcs_hold[d] = 1'b1;

    // Let the commit stage fill, after which it draws nothing
    wait_cycles(8);
    @(negedge clk);
    since = link_since_sync[d];
    draws = link_draws[d];
    apb_write(d, REG_SYNC_INTERVAL, 32'(since + 1));

    // Wait for more than four pairs to fall due
    @(negedge clk);
    waited = 12;
    while (!link_credit_due(d) && waited < LINK_HOLD_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    aimed = link_credit_due(d) && link_draws[d] == draws && !link_replay_active(d);
    $display("[cycle %0d] %0d->%0d: PCS held %0d cycles, %0d flits since the last sync, credit flit %s",
             cycle, d, 1 - d, waited, since, link_credit_due(d) ? "due" : "not due");
    pcs_hold[d] = 1'b0;
    wait_cycles(16);
    apb_write(d, REG_SYNC_INTERVAL, 32'(interval));
  endtask

  // Start a replay at sender d while a credit flit is due there, and keep it short, so that the
  // credit flit follows it. The next data flit from d is corrupted, and the PCS of d is held from
  // the data flit after it, which makes the peer send its NAK, until the replay has started. The
  // frees of d pile up meanwhile, and releasing HBM d lets its consumer free the requests held
  // behind it. No sync is drawn while the PCS is held, so none waits in the commit stage.
  task automatic aim_replay_credit(int d, output bit aimed);
    longint deadline, sent, held_at;
    int lost, naks;
    bit due_before;
    bit [31:0] interval;
    aimed = 1'b0;
    deadline = cycle + 4000;
    while (link_replay_active(d) && cycle < deadline) @(negedge clk);
    apb_read(d, REG_SYNC_INTERVAL, interval);
    apb_write(d, REG_SYNC_INTERVAL, 32'hFFFF);

    // Corrupt the next data flit and hold the PCS once the one after it has left
    lost = cstat[d].corrupted_type[1];
    naks = link_naks_sent[1-d];
    ccfg[d].corrupt_next_of[1] = 1'b1;
    deadline = cycle + 2000;
    while (cstat[d].corrupted_type[1] == lost && cycle < deadline) @(negedge clk);
    sent = cstat[d].all_data_flits;
    while (cstat[d].all_data_flits < sent + 2 && cycle < deadline) @(negedge clk);
    ccfg[d].corrupt_next_of[1] = 1'b0;
    if (cstat[d].all_data_flits < sent + 2) begin
      $display("[cycle %0d] %0d->%0d: no data flit followed the corrupted one", cycle, d, 1 - d);
      hcfg[d].ready_pct = 90;
      apb_write(d, REG_SYNC_INTERVAL, interval);
      return;
    end
    pcs_hold[d] = 1'b1;
    held_at = cycle;
    hcfg[d].ready_pct = 90;

    // Wait for the NAK, then for the replay it starts
    deadline = cycle + 4 * longint'(ccfg[0].latency + ccfg[1].latency) + 200;
    while (link_naks_sent[1-d] == naks && cycle < deadline) @(negedge clk);
    if (link_naks_sent[1-d] != naks)
      deadline = link_nak_cycle[1-d] + longint'(ccfg[1-d].latency) + 64;
    due_before = 1'b0;
    while (!link_replay_active(d) && cycle < deadline) begin
      due_before = link_credit_due(d);
      @(negedge clk);
    end
    aimed = due_before && link_replay_active(d);

    // Let the replay put its first flit on offer before the release
    wait_cycles(4);
    @(negedge clk);
    $display(
        "[cycle %0d] %0d->%0d: replay %s after a PCS hold of %0d cycles, credit flit %s as it started",
        cycle, d, 1 - d, link_replay_active(d) ? "started" : "not started", cycle - held_at,
        due_before ? "due" : "not due");
    pcs_hold[d] = 1'b0;
    apb_write(d, REG_SYNC_INTERVAL, interval);
  endtask

  // Writes of one class from instance 0 only, so that instance 1 frees on one VC
  function automatic void link_one_class_writes(int per_port, int ports);
    for (int m = 0; m < NUM_MASTER; m++) begin
      mcfg[m].target = mstat[m].generated;
      if (m < ports) begin
        iso_requester(m, 100, 256, 0);
        mcfg[m].target = mstat[m].generated + per_port;
      end
    end
  endfunction

  // A VC above half the counter range with deltas lost, then syncs
  task automatic test_sync_above_half(int per_port);
    bit [31:0] value;
    link_case_start(0);
    write_both(REG_SYNC_INTERVAL, 32'd16);
    link_one_class_writes(per_port, NUM_PORT);
    hcfg[1].ready_pct = 0;
    $display("%s: instance 0 writes 256 B on class 0 while HBM 1 takes nothing", test_name);
    fork
      run_phase(test_name, NUM_MASTER'(4'hF));
      begin
        while (credit_sent[0][1] < 13'd4400 && cycle < 60000) wait_cycles(16);
        $display(
            "[cycle %0d] %0d shared slots of VC 0 sent; HBM 1 drains slowly and the credits to instance 0 are corrupted",
            cycle, credit_sent[0][1]);
        ccfg[1].corrupt_types = 8'h07;
        ccfg[1].corrupt_one_in = 3;
        hcfg[1].ready_pct = 4;
        wait_cycles(6000);
        ccfg[1].corrupt_one_in = 0;
        ccfg[1].corrupt_types = 8'hFF;
        hcfg[1].ready_pct = 90;
        $display("[cycle %0d] corruption stopped, HBM 1 at full speed", cycle);
      end
    join
    link_case_end(test_name, 1'b0);
    apb_read(0, LINK_REG_CNT_SYNC, value);
    if (value != 0) fail($sformatf("instance 0: CNT_SYNC %0d, a sync was rejected", value));
    case_needs("syncs taken with over 4,096 slots outstanding on a pair and deltas lost",
               lstat[1].sync_above_half);
    case_needs(
        "credit-bearing flits corrupted toward instance 0",
        cstat[1].corrupted_type[0] + cstat[1].corrupted_type[1] + cstat[1].corrupted_type[2]);
  endtask

  // Syncs and credit flits close together, with the credit settings given
  task automatic test_sync_credit(bit [31:0] credit_cfg, int interval, int per_port,
                                  int hold = 300, bit hold_responses = 1'b0);
    int rready_pct[NUM_MASTER], bready_pct[NUM_MASTER];
    int aimed_count = 0;
    link_case_start(per_port);

    // Give each port its own class with 64 B reads and writes, so that held writes fill the
    // reserved pools and read requests on all four classes take both pools
    if (hold_responses)
      for (int m = 0; m < NUM_MASTER; m++) begin
        iso_requester(m, 50, 64, m % NUM_PORT);
        mcfg[m].target = per_port;
      end
    write_both(REG_CREDIT_CFG, credit_cfg);
    write_both(REG_SYNC_INTERVAL, 32'(interval));

    // Keep the traffic going until the aimed holds are done
    if (test_name == "sync_behind_credit_flit")
      for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = LINK_ENDLESS;
    $display("%s: CREDIT_CFG %h, SYNC_INTERVAL %0d, both HBMs%s held for %0d cycles four times",
             test_name, credit_cfg, interval, hold_responses ? " and every B and R channel" : "",
             hold);
    fork
      run_phase(test_name, '1);
      begin
        for (int k = 0; k < 4; k++) begin
          wait_cycles(400);
          hcfg[0].ready_pct = 0;
          hcfg[1].ready_pct = 0;

          // Hold the responses too, so that the B and R channels of all ports free together
          for (int m = 0; m < NUM_MASTER && hold_responses; m++) begin
            bready_pct[m] = mcfg[m].bready_pct;
            rready_pct[m] = mcfg[m].rready_pct;
            mcfg[m].bready_pct = 0;
            mcfg[m].rready_pct = 0;
          end
          wait_cycles(hold);
          hcfg[0].ready_pct = 90;
          hcfg[1].ready_pct = 90;
          for (int m = 0; m < NUM_MASTER && hold_responses; m++) begin
            mcfg[m].bready_pct = bready_pct[m];
            mcfg[m].rready_pct = rready_pct[m];
          end

          // Aim a credit flit right before a sync on each direction while the frees pile up
          if (test_name == "sync_behind_credit_flit")
            for (int d = 0; d < NUM_INST; d++) begin
              bit aimed = 1'b0;
              for (int t = 0; t < 4 && !aimed; t++) begin
                aim_sync_behind_credit(d, interval, aimed);
                if (aimed) aimed_count++;
              end
            end
        end
        if (test_name == "sync_behind_credit_flit") link_stop_traffic(per_port);
      end
    join
    link_case_end(test_name, 1'b1);
    case (test_name)
      "sync_while_deltas_pending":
      case_needs("syncs drawn while deltas were pending",
                 lstat[0].sync_pending + lstat[1].sync_pending);
      "sync_behind_credit_flit": begin
        $display("FIGURE %s: PCS holds released with a credit flit due and a sync next: %0d",
                 test_name, aimed_count);
        case_needs("syncs sent right behind a credit flit",
                   lstat[0].sync_after_credit + lstat[1].sync_after_credit);
      end
      "credit_flit_single_index": begin
        $display("FIGURE %s: credit flits with a single pair: %0d", test_name,
                 lstat[0].credit_single + lstat[1].credit_single);
        case_needs("credit flits checked against the freed counts",
                   lstat[0].credit_flits + lstat[1].credit_flits);
      end
      "sync_frees_in_draw_cycle":
      case_needs("syncs with a free in the cycle after their sample",
                 lstat[0].sync_free_next + lstat[1].sync_free_next);
      default: ;
    endcase
  endtask

  // A forged sync value beyond the accept window must be ignored and counted
  task automatic test_sync_reject(int per_port);
    bit [31:0] value;
    link_case_start(per_port);
    write_both(REG_SYNC_INTERVAL, 32'd64);
    fork
      run_phase(test_name, '1);
      begin
        wait_cycles(3000);
        $display(
            "[cycle %0d] moving VC 0 reserved of the next 3 syncs 1->0 2,000 slots ahead, with a good CRC",
            cycle);
        ccfg[1].forge_sync = 3;
      end
    join
    link_case_end(test_name, 1'b0);
    apb_read(0, LINK_REG_CNT_SYNC, value);
    $display("FIGURE %s: %0d syncs forged, CNT_SYNC of instance 0 reads %0d", test_name,
             cstat[1].forged, value);
    if (cstat[1].forged != 3) fail($sformatf("%0d syncs forged, expected 3", cstat[1].forged));
    if (value != 32'(cstat[1].forged))
      fail($sformatf("instance 0: CNT_SYNC %0d after %0d forged sync values", value, cstat[1].forged
           ));
    if (lstat[1].syncs_rejected != longint'(cstat[1].forged))
      fail($sformatf(
           "the testbench predicted %0d rejected values for %0d forged syncs",
           lstat[1].syncs_rejected,
           cstat[1].forged
           ));
    apb_read(0, REG_IRQ_STATUS, value);
    if (!value[IRQ_SYNC]) fail($sformatf("instance 0: IRQ_STATUS %h without SYNC", value));
    apb_read(1, LINK_REG_CNT_SYNC, value);
    if (value != 0)
      fail($sformatf("instance 1: CNT_SYNC %0d, nothing was forged toward it", value));
  endtask

  // Reset one side twice, the second time while the peer's init flits are in flight
  task automatic test_reset_init_in_flight(int per_port);
    int latency;
    longint deadline;
    latency = ccfg[0].latency;
    reset_both(20);
    bring_up();
    link_check_start();
    set_all(MODE_RANDOM, 1 << 24);
    fork
      run_phase({test_name, " with resets"}, '1);
      begin
        wait_cycles(3000);
        credit_check_after = 64'h7FFF_FFFF_FFFF_FFFF;
        apb_write(0, REG_IRQ_STATUS, 32'h1FF);
        apb_write(0, REG_IRQ_ENABLE, 32'h1 << IRQ_PEER_RESET);
        assert_reset(1);
        wait_cycles(20);
        release_reset(1, -1);
        reconfigure(1);
        deadline = cycle + 4 * latency + 4000;
        while (irq[0] !== 1'b1 && cycle < deadline) @(negedge clk);
        if (irq[0] !== 1'b1) fail("instance 0 saw no peer reset");
        void'(allow_reset_outcome(0));
        void'(allow_reset_outcome(1));
        void'(allow_reset_outcome(2));
        void'(allow_reset_outcome(3));
        $display("[cycle %0d] instance 0 initializes; resetting instance 1 again %0d cycles later",
                 cycle, latency / 2);
        wait_cycles(latency / 2);
        assert_reset(1);
        wait_cycles(20);
        lstat[0].old_init_after_release = 0;
        release_reset(1, -1);
        reconfigure(1);
        wait_up();
        apb_write(0, REG_IRQ_ENABLE, 32'h1FF);
        check_stays_up(2 * latency + 1500);
        for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = mstat[m].generated + per_port;
      end
    join
    final_checks(1'b0);
    reset_checks(test_name);
    link_quiet_check(test_name);
    link_report(test_name);
    report_transactions();
    case_needs(
        "init flits of instance 0 sent before instance 1's second release and received after it",
        lstat[0].old_init_after_release);
  endtask

  // Both resets released in the same cycle
  task automatic test_reset_together(int per_port);
    bit [31:0] value;
    int latency;
    latency = ccfg[0].latency;
    reset_both(20);
    bring_up();
    link_check_start();
    set_all(MODE_RANDOM, 1 << 24);
    fork
      run_phase({test_name, " with resets"}, '1);
      begin
        wait_cycles(3000);
        for (int d = 0; d < NUM_INST; d++) lstat[d].init_ack_at_up = 0;
        reset_pair(0, 0, 40);
        wait_cycles(2 * latency + 1500);
        for (int i = 0; i < NUM_INST; i++) begin
          apb_read(i, REG_IRQ_STATUS, value);
          if (value[IRQ_PEER_RESET] || value[IRQ_LINK_FAIL])
            fail($sformatf(
                 "instance %0d: IRQ_STATUS %h after both resets were released together", i, value));
          apb_read(i, REG_LINK_STATUS, value);
          if (value[2:0] != 3'b001) fail($sformatf("instance %0d: LINK_STATUS %h", i, value));
        end
        for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = mstat[m].generated + per_port;
      end
    join
    final_checks(1'b0);
    reset_checks(test_name);
    link_quiet_check(test_name);
    link_report(test_name);
    report_transactions();
    case_needs("init flits with init-ack set received by a side already up",
               lstat[0].init_ack_at_up + lstat[1].init_ack_at_up);
  endtask

  // The peer's open init flits are lost, so the first init flit seen carries init-ack
  task automatic test_init_ack_first(int per_port);
    ccfg[0].drop_init_open = 1'b1;
    link_check_start();
    reset_both(20);
    bring_up();
    ccfg[0].drop_init_open = 1'b0;
    $display("[cycle %0d] %0d open init flits of instance 0 dropped", cycle,
             cstat[0].init_open_dropped);
    if (lstat[0].rx_init_open != 0)
      fail($sformatf(
           "instance 1 received %0d open init flits from instance 0", lstat[0].rx_init_open));
    case_needs("open init flits of instance 0 dropped", cstat[0].init_open_dropped);
    case_needs("init flits with init-ack received by instance 1", lstat[0].rx_init_ack);
    start_credit_watch();
    set_all(MODE_RANDOM, per_port);
    run_phase(test_name, '1);
    link_case_end(test_name, 1'b1);
  endtask

  // The first data flit of each direction is lost while the peer acks 0
  task automatic test_first_data_lost(int per_port);
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].corrupt_types = 8'h02;
      ccfg[d].corrupt_run   = 1;
    end
    link_case_start(per_port);
    wait_cycles(500);
    run_phase(test_name, '1);
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].corrupt_types = 8'hFF;
      if (cstat[d].corrupted_type[1] != 1 || cstat[d].corrupted != 1)
        fail($sformatf(
             "direction %0d->%0d: %0d flits corrupted, %0d of them data; expected the first data flit alone",
             d,
             1 - d,
             cstat[d].corrupted,
             cstat[d].corrupted_type[1]
             ));
      if (cstat[d].replays == 0) fail($sformatf("direction %0d->%0d: no replay", d, 1 - d));
    end
    link_case_end(test_name, 1'b0);
    case_needs("flits acking 0 received after the first data flit was sent",
               lstat[0].ack_zero_after_first + lstat[1].ack_zero_after_first);
    for (int i = 0; i < NUM_INST; i++) begin
      bit [31:0] count[6];
      read_counters(i, count);
      if (count[0] != 1 || count[4] != 0 || count[5] != 0)
        fail($sformatf(
             "instance %0d: CNT_CRC %0d, CNT_SYNC %0d, CNT_PROTOCOL %0d, expected 1, 0, 0",
             i,
             count[0],
             count[4],
             count[5]
             ));
    end
  endtask

  // Two ports of one request VC against its reserved pool alone
  task automatic test_reserved_two_ports(int per_port);
    bit [31:0] value;
    longint peak, waited;
    link_case_start(0);
    write_both(LINK_REG_VC_CAP, 32'd0);
    link_one_class_writes(per_port, 2);
    $display("%s: VC_CAP[0] 0, instance 0 ports 0 and 1 write 256 B on class 0", test_name);
    waited = g_inst[0].u_ep.u_link.u_slot_mon.slots_credit;
    hcfg[1].ready_pct = 0;
    fork
      run_phase(test_name, NUM_MASTER'(4'h3));
      begin
        wait_cycles(3000);
        hcfg[1].ready_pct = 3;
        wait_cycles(5000);
        hcfg[1].ready_pct = 90;
      end
    join
    waited = g_inst[0].u_ep.u_link.u_slot_mon.slots_credit - waited;
    peak   = longint'(g_inst[1].u_ep.u_link.u_slot_mon.peak_vc[0]);
    $display(
        "FIGURE %s: VC 0 of instance 1 peaked at %0d slots, instance 0 left %0d slots empty for want of credit",
        test_name, peak, waited);
    if (peak > LINK_RESERVED)
      fail($sformatf("VC 0 held %0d slots with a cap of 0 and %0d reserved", peak, LINK_RESERVED));
    if (peak < LINK_RESERVED - 16)
      fail($sformatf("VC 0 peaked at %0d slots: pool never near full", peak));
    apb_read(1, LINK_REG_CNT_PROTOCOL, value);
    if (value != 0) fail($sformatf("instance 1: CNT_PROTOCOL %0d", value));
    case_needs("payload slots left empty for want of credit", waited);
    write_both(LINK_REG_VC_CAP, 32'(LINK_SHARED));
    link_case_end(test_name, 1'b1);
  endtask
