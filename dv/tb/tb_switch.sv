// Switch-port top-level testbench

`include "dv/tb/tbl_tb_test.svh"

module tb_switch;

  import tbl_tb_ref::*;
  import tbl_tb_sw_ref::*;
  import tbl_tb_share_ref::*;

  localparam int HALF_PERIOD = 1111;
  localparam int PROGRESS_EVERY = 5000;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_LINK_STATUS = 12'h008;
  localparam bit [11:0] REG_DIE_ID = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam bit [11:0] REG_VC_WEIGHT_LO = 12'h020;
  localparam bit [11:0] REG_VC_WEIGHT_HI = 12'h024;
  localparam bit [11:0] REG_VC_CAP = 12'h040;
  localparam bit [11:0] REG_CREDIT_CFG = 12'h070;
  localparam bit [11:0] REG_CNT_CRC = 12'h100;
  localparam bit [31:0] ID_VALUE = 32'h5442_4C01;
  localparam int IRQ_CRC = 0;
  localparam int IRQ_LINK_FAIL = 6;
  localparam int IRQ_PEER_RESET = 7;
  localparam int IRQ_LINK_UP = 8;
  localparam int RES_SLOTS = 64;

  // Targets of the requirements
  localparam real CAPACITY_TARGET = 90.0;
  localparam real LOSSY_TARGET = 85.0;
  localparam real FAIR_SHARE_TARGET = 95.0;
  localparam real WEIGHT_TOLERANCE = 3.0;
  localparam real CREDIT_FLIT_TARGET = 1.0;
  localparam int CREDIT_DELAY_BASE = 64;

  logic clk = 1'b0;
  logic rst_n[NUM_INST];

  // PCS beats, indexed by the sending instance
  wire tx_valid[NUM_INST];
  wire tx_ready[NUM_INST];
  wire tx_sof[NUM_INST];
  wire [1023:0] tx_data[NUM_INST];
  wire rx_valid[NUM_INST];
  wire rx_sof[NUM_INST];
  wire [1023:0] rx_data[NUM_INST];
  wire irq[NUM_INST];

  // Register requests, served by one process per instance
  bit apb_pending[NUM_INST];
  bit apb_is_write[NUM_INST];
  bit [11:0] apb_addr[NUM_INST];
  bit [31:0] apb_wdata[NUM_INST];
  bit [31:0] apb_rdata[NUM_INST];
  bit apb_slverr[NUM_INST];

  string test_name = "sw_uc1";
  bit configured = 1'b0;
  int tests_started = 0;
  longint watchdog = 0;
  int msgs = 0;
  int latency = 200;
  longint reset_cycles_checked = 0;
  int window = 8000;

  // Slot monitor counts at the edges of the measured window
  mon_t mon_start[NUM_INST];
  mon_t mon_end[NUM_INST];
  longint window_start = 0;
  longint window_end = 0;

  always #HALF_PERIOD clk = ~clk;

  // Count cycles on the falling edge so every model sees one value per rising edge
  always @(negedge clk) cycle++;

  for (genvar i = 0; i < NUM_INST; i++) begin : g_inst
    wire [   7:0] sw_tx_valid;
    wire [   7:0] sw_tx_ready;
    wire [8191:0] sw_tx_data;
    wire [  31:0] sw_tx_nslots;
    wire [   7:0] sw_tx_sop;
    wire [   7:0] sw_tx_eop;
    wire [   7:0] sw_rx_valid;
    wire [   7:0] sw_rx_ready;
    wire [8191:0] sw_rx_data;
    wire [  31:0] sw_rx_nslots;
    wire [   7:0] sw_rx_sop;
    wire [   7:0] sw_rx_eop;

    wire          psel;
    wire          penable;
    wire          pwrite;
    wire [  11:0] paddr;
    wire [  31:0] pwdata;
    wire [   3:0] pstrb;
    wire [   2:0] pprot;
    wire [  31:0] prdata;
    wire          pready;
    wire          pslverr;

    tbl_switch_port u_dut (
        .clk(clk),
        .rst_n(rst_n[i]),
        .sw_tx_valid(sw_tx_valid),
        .sw_tx_ready(sw_tx_ready),
        .sw_tx_data(sw_tx_data),
        .sw_tx_nslots(sw_tx_nslots),
        .sw_tx_sop(sw_tx_sop),
        .sw_tx_eop(sw_tx_eop),
        .sw_rx_valid(sw_rx_valid),
        .sw_rx_ready(sw_rx_ready),
        .sw_rx_data(sw_rx_data),
        .sw_rx_nslots(sw_rx_nslots),
        .sw_rx_sop(sw_rx_sop),
        .sw_rx_eop(sw_rx_eop),
        .psel(psel),
        .penable(penable),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .pstrb(pstrb),
        .pprot(pprot),
        .prdata(prdata),
        .pready(pready),
        .pslverr(pslverr),
        .irq(irq[i]),
        .pcs_tx_valid(tx_valid[i]),
        .pcs_tx_ready(tx_ready[i]),
        .pcs_tx_sof(tx_sof[i]),
        .pcs_tx_data(tx_data[i]),
        .pcs_rx_valid(rx_valid[1-i]),
        .pcs_rx_sof(rx_sof[1-i]),
        .pcs_rx_data(rx_data[1-i])
    );

    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      tbl_tb_sw_source #(
          .INST(i),
          .VC  (v)
      ) u_source (
          .clk(clk),
          .rst_n(rst_n[i]),
          .valid(sw_tx_valid[v]),
          .ready(sw_tx_ready[v]),
          .data(sw_tx_data[1024*v+:1024]),
          .nslots(sw_tx_nslots[4*v+:4]),
          .sop(sw_tx_sop[v]),
          .eop(sw_tx_eop[v])
      );

      tbl_tb_sw_sink #(
          .INST(i),
          .VC  (v)
      ) u_sink (
          .clk(clk),
          .rst_n(rst_n[i]),
          .valid(sw_rx_valid[v]),
          .ready(sw_rx_ready[v]),
          .data(sw_rx_data[1024*v+:1024]),
          .nslots(sw_rx_nslots[4*v+:4]),
          .sop(sw_rx_sop[v]),
          .eop(sw_rx_eop[v])
      );
    end

    tbl_tb_apb #(
        .INST(i)
    ) u_apb (
        .clk(clk),
        .psel(psel),
        .penable(penable),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .pstrb(pstrb),
        .pprot(pprot),
        .prdata(prdata),
        .pready(pready),
        .pslverr(pslverr)
    );

    always begin
      bit [31:0] rdata;
      bit slverr;
      wait (apb_pending[i]);
      u_apb.transfer(apb_is_write[i], apb_addr[i], apb_wdata[i], rdata, slverr);
      apb_rdata[i]   = rdata;
      apb_slverr[i]  = slverr;
      apb_pending[i] = 1'b0;
    end

    tbl_tb_channel #(
        .DIR(i)
    ) u_channel (
        .clk(clk),
        .tx_rst_n(rst_n[i]),
        .tx_valid(tx_valid[i]),
        .tx_ready(tx_ready[i]),
        .tx_sof(tx_sof[i]),
        .tx_data(tx_data[i]),
        .rx_valid(rx_valid[i]),
        .rx_sof(rx_sof[i]),
        .rx_data(rx_data[i])
    );

    // Check that no port accepts or offers a transfer while in reset
    always @(posedge clk) begin
      if (rst_n[i] === 1'b0) begin
        reset_cycles_checked++;
        if (sw_tx_ready !== 8'h00 || sw_rx_valid !== 8'h00 || pready !== 1'b0 ||
            tx_valid[i] !== 1'b0)
          fail($sformatf(
               "instance %0d in reset: stream ready %b, stream valid %b, pready %b, PCS valid %b",
               i,
               sw_tx_ready,
               sw_rx_valid,
               pready,
               tx_valid[i]
               ));
      end
    end

    // Copy the slot monitor counts between clock edges
    always @(negedge clk) begin
      mon[i].flits = u_dut.u_link.u_slot_mon.flits;
      mon[i].slots_msg = u_dut.u_link.u_slot_mon.slots_msg;
      mon[i].slots_no_msg = u_dut.u_link.u_slot_mon.slots_no_msg;
      mon[i].slots_credit = u_dut.u_link.u_slot_mon.slots_credit;
      mon[i].slots_replay_full = u_dut.u_link.u_slot_mon.slots_replay_full;
      mon[i].slots_replayed = u_dut.u_link.u_slot_mon.slots_replayed;
      mon[i].slots_control = u_dut.u_link.u_slot_mon.slots_control;
      mon[i].peak_shared = u_dut.u_link.u_slot_mon.peak_shared;
      for (int v = 0; v < NUM_VC; v++) begin
        mon[i].peak_vc[v] = u_dut.u_link.u_slot_mon.peak_vc[v];
        mon[i].vc_occ[v]  = u_dut.u_link.u_slot_mon.vc_occ[v];
        for (int p = 0; p < 2; p++) begin
          mon[i].freed[v][p] = u_dut.u_link.u_slot_mon.freed[v][p];
          mon[i].returned[v][p] = u_dut.u_link.u_slot_mon.returned[v][p];
        end
      end
    end
  end

  // Freed-slot to credit delay, matched by count across the two instances
  typedef struct packed {
    longint count;
    longint stamp;
  } freed_mark_t;

  freed_mark_t freed_marks[NUM_INST][NUM_VC][2][$];
  longint last_freed[NUM_INST][NUM_VC][2];
  longint credit_delay_max[NUM_INST];
  longint credit_delay_sum[NUM_INST];
  longint credit_delay_count[NUM_INST];
  bit track_credit = 1'b0;

  function automatic void clear_credit_delay();
    for (int d = 0; d < NUM_INST; d++) begin
      credit_delay_max[d]   = 0;
      credit_delay_sum[d]   = 0;
      credit_delay_count[d] = 0;
      for (int v = 0; v < NUM_VC; v++)
      for (int p = 0; p < 2; p++) begin
        freed_marks[d][v][p].delete();
        last_freed[d][v][p] = longint'(mon[1-d].freed[v][p]);
      end
    end
  endfunction

  // Data sent by d is freed at 1-d and returned to the tracker of d
  always @(posedge clk) begin
    if (track_credit) begin
      for (int d = 0; d < NUM_INST; d++)
      for (int v = 0; v < NUM_VC; v++)
      for (int p = 0; p < 2; p++) begin
        longint freed_now, returned_now, delay;
        freed_now = longint'(mon[1-d].freed[v][p]);
        returned_now = longint'(mon[d].returned[v][p]);
        if (freed_now > last_freed[d][v][p]) freed_marks[d][v][p].push_back('{freed_now, cycle});
        last_freed[d][v][p] = freed_now;
        while (freed_marks[d][v][p].size() > 0 && freed_marks[d][v][p][0].count <= returned_now) begin
          delay = cycle - freed_marks[d][v][p][0].stamp;
          if (delay > credit_delay_max[d]) credit_delay_max[d] = delay;
          credit_delay_sum[d] += delay;
          credit_delay_count[d]++;
          void'(freed_marks[d][v][p].pop_front());
        end
      end
    end
  end

  // Register access by instance number
  task automatic apb_access(int inst, bit is_write, bit [11:0] addr, bit [31:0] wdata,
                            output bit [31:0] rdata);
    apb_is_write[inst] = is_write;
    apb_addr[inst] = addr;
    apb_wdata[inst] = wdata;
    apb_pending[inst] = 1'b1;
    wait (!apb_pending[inst]);
    rdata = apb_rdata[inst];
    if (apb_slverr[inst])
      fail($sformatf("APB %0d: %s of %h got PSLVERR", inst, is_write ? "write" : "read", addr));
  endtask

  task automatic apb_read(int inst, bit [11:0] addr, output bit [31:0] data);
    apb_access(inst, 1'b0, addr, 32'h0, data);
  endtask

  task automatic apb_write(int inst, bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    apb_access(inst, 1'b1, addr, data, unused);
  endtask

  task automatic write_both(bit [11:0] addr, bit [31:0] data);
    apb_write(0, addr, data);
    apb_write(1, addr, data);
  endtask

  task automatic read_counters(int inst, output bit [31:0] count[6]);
    for (int c = 0; c < 6; c++) apb_read(inst, REG_CNT_CRC + 12'(4 * c), count[c]);
  endtask

  function automatic longint source_first_taken(int inst, int vc);
    longint taken[NUM_INST][NUM_VC];
    taken[0][0] = g_inst[0].g_vc[0].u_source.first_taken;
    taken[0][1] = g_inst[0].g_vc[1].u_source.first_taken;
    taken[0][2] = g_inst[0].g_vc[2].u_source.first_taken;
    taken[0][3] = g_inst[0].g_vc[3].u_source.first_taken;
    taken[0][4] = g_inst[0].g_vc[4].u_source.first_taken;
    taken[0][5] = g_inst[0].g_vc[5].u_source.first_taken;
    taken[0][6] = g_inst[0].g_vc[6].u_source.first_taken;
    taken[0][7] = g_inst[0].g_vc[7].u_source.first_taken;
    taken[1][0] = g_inst[1].g_vc[0].u_source.first_taken;
    taken[1][1] = g_inst[1].g_vc[1].u_source.first_taken;
    taken[1][2] = g_inst[1].g_vc[2].u_source.first_taken;
    taken[1][3] = g_inst[1].g_vc[3].u_source.first_taken;
    taken[1][4] = g_inst[1].g_vc[4].u_source.first_taken;
    taken[1][5] = g_inst[1].g_vc[5].u_source.first_taken;
    taken[1][6] = g_inst[1].g_vc[6].u_source.first_taken;
    taken[1][7] = g_inst[1].g_vc[7].u_source.first_taken;
    return taken[inst][vc];
  endfunction

  function automatic longint apb_done_cycle(int inst);
    return (inst == 0) ? g_inst[0].u_apb.last_done_cycle : g_inst[1].u_apb.last_done_cycle;
  endfunction

  function automatic int apb_waits(int inst);
    return (inst == 0) ? g_inst[0].u_apb.last_waits : g_inst[1].u_apb.last_waits;
  endfunction

  function automatic real percent(longint num, longint den);
    return (den == 0) ? 0.0 : 100.0 * real'(num) / real'(den);
  endfunction

  // Print a figure beside its target; the test runner fails a test on a MISS line
  function automatic void figure_min(string name, longint num, longint den, real target);
    string verdict;
    if (den == 0) verdict = "MISS (nothing measured)";
    else verdict = (percent(num, den) >= target) ? "met" : "MISS";
    $display("FIGURE %s: %0.2f%% (%0d / %0d), target >= %0.0f%%: %s", name, percent(num, den), num,
             den, target, verdict);
  endfunction

  function automatic int total_generated();
    int sum = 0;
    for (int i = 0; i < NUM_INST; i++) for (int v = 0; v < NUM_VC; v++) sum += generated[i][v];
    return sum;
  endfunction

  function automatic int total_delivered();
    int sum = 0;
    for (int i = 0; i < NUM_INST; i++) for (int v = 0; v < NUM_VC; v++) sum += delivered[i][v];
    return sum;
  endfunction

  function automatic void progress();
    $display("[cycle %0d] %s: %0d messages generated, %0d delivered, %0d in flight, %0d errors",
             cycle, test_name, total_generated(), total_delivered(), pending_msgs(), errors);
  endfunction

  task automatic finish(string reason);
    if (errors == 0 && reason == "") begin
      $display("%s: PASS", test_name);
      $finish;
      return;
    end
    if (reason == "") reason = $sformatf("%0d errors, first: %s", errors, first_message);
    $display("%s: FAIL (%s)", test_name, reason);
    $fatal(1, "%s failed", test_name);
  endtask

  // Cycle watchdog and progress
  always @(negedge clk) begin
    if (cycle % PROGRESS_EVERY == 0) progress();
    if (watchdog > 0 && cycle >= watchdog) begin
      progress();
      for (int i = 0; i < NUM_INST; i++)
      for (int v = 0; v < NUM_VC; v++)
      if (exp_q[i][v].size() > 0 || generated[i][v] != accepted[i][v])
        $display(
            "watchdog: instance %0d VC %0d generated %0d, taken %0d, delivered %0d, %0d waiting",
            i,
            v,
            generated[i][v],
            accepted[i][v],
            delivered[i][v],
            exp_q[i][v].size()
        );
      for (int d = 0; d < NUM_INST; d++)
      $display(
          "watchdog: channel %0d->%0d carried %0d flits, %0d data",
          d,
          1 - d,
          cstat[d].all_flits,
          cstat[d].all_data_flits
      );
      finish($sformatf("watchdog at cycle %0d", cycle));
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Hold reset, then release it between clock edges
  task automatic reset_both(int cycles);
    @(negedge clk);
    #1;
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    wait_cycles(cycles);
    @(negedge clk);
    #1;
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
  endtask

  task automatic wait_up(int deadline_cycles);
    bit [31:0] value;
    bit up[NUM_INST];
    longint deadline;
    deadline = cycle + longint'(deadline_cycles);
    up[0] = 1'b0;
    up[1] = 1'b0;
    while (!(up[0] && up[1]) && cycle < deadline) begin
      wait_cycles(32);
      for (int i = 0; i < NUM_INST; i++) begin
        apb_read(i, REG_LINK_STATUS, value);
        up[i] = value[0];
      end
    end
    if (!(up[0] && up[1])) fail($sformatf("link not up on both sides by cycle %0d", cycle));
    else $display("[cycle %0d] link up on both instances", cycle);
    credit_check_after = cycle + longint'(ccfg[0].latency + ccfg[1].latency) + 200;
  endtask

  // Check the ID, program the die numbers and wait for the link
  task automatic bring_up();
    bit [31:0] value;
    for (int i = 0; i < NUM_INST; i++) begin
      apb_read(i, REG_ID, value);
      if (value != ID_VALUE) fail($sformatf("instance %0d: ID reads %h", i, value));
      apb_write(i, REG_DIE_ID, 32'(die_id[i]));
      apb_write(i, REG_IRQ_ENABLE, 32'h1FF);
    end
    $display("[cycle %0d] waiting for link up", cycle);
    wait_up(4 * (ccfg[0].latency + ccfg[1].latency) + 6000);
  endtask

  function automatic void set_sinks(int ready_pct);
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < NUM_VC; v++) begin
      kcfg[i][v].ready_pct = ready_pct;
      kcfg[i][v].hold = 1'b0;
    end
  endfunction

  function automatic void set_gaps(int gap_pct);
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < NUM_VC; v++) scfg[i][v].gap_pct = gap_pct;
  endfunction

  // Give each selected source a number of messages to send, or stop every source
  function automatic void start_sources(bit [NUM_INST-1:0] insts, bit [NUM_VC-1:0] vcs, int count);
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < NUM_VC; v++)
    if (insts[i] && vcs[v]) begin
      scfg[i][v].target = generated[i][v] + count;
      scfg[i][v].go = 1'b1;
    end
  endfunction

  function automatic void stop_sources();
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < NUM_VC; v++) scfg[i][v].target = generated[i][v];
  endfunction

  function automatic bit source_done(int i, int v);
    return generated[i][v] >= scfg[i][v].target && accepted[i][v] == generated[i][v];
  endfunction

  function automatic bit sources_done();
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < NUM_VC; v++) if (!source_done(i, v)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void clear_channel_counts();
    for (int d = 0; d < NUM_INST; d++) begin
      cstat[d].flits = 0;
      cstat[d].data_flits = 0;
      cstat[d].idle_flits = 0;
      cstat[d].credit_flits = 0;
      cstat[d].sync_flits = 0;
      cstat[d].init_flits = 0;
      cstat[d].msg_slots = 0;
      cstat[d].new_slots = 0;
    end
  endfunction

  function automatic void open_window();
    for (int i = 0; i < NUM_INST; i++) mon_start[i] = mon[i];
    clear_window();
    clear_channel_counts();
    for (int d = 0; d < NUM_INST; d++) ccfg[d].measure = 1'b1;
    measure = 1'b1;
    window_start = cycle;
  endfunction

  function automatic void close_window();
    for (int i = 0; i < NUM_INST; i++) mon_end[i] = mon[i];
    for (int d = 0; d < NUM_INST; d++) ccfg[d].measure = 1'b0;
    measure = 1'b0;
    window_end = cycle;
  endfunction

  // Wait until every message taken has arrived
  task automatic drain(string label);
    while (!sources_done() || pending_required() > 0) @(posedge clk);
    wait_cycles(50);
    $display("[cycle %0d] %s: every message delivered", cycle, label);
  endtask

  // Send a number of messages per source, measuring while every source is still busy
  task automatic run_phase(string label, bit [NUM_INST-1:0] insts, bit [NUM_VC-1:0] vcs, int count);
    bit busy;
    $display("[cycle %0d] phase %s starts: %0d messages on each selected VC", cycle, label, count);
    start_sources(insts, vcs, count);
    open_window();
    busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      for (int i = 0; i < NUM_INST; i++)
      for (int v = 0; v < NUM_VC; v++) if (insts[i] && vcs[v] && source_done(i, v)) busy = 1'b0;
    end
    close_window();
    $display("[cycle %0d] phase %s: first source done, %0d cycles measured", cycle, label,
             window_end - window_start);
    drain(label);
  endtask

  // Run every selected source without limit for a fixed window
  task automatic saturate_window(string label, bit [NUM_INST-1:0] insts, bit [NUM_VC-1:0] vcs,
                                 int warmup, int cycles);
    start_sources(insts, vcs, 1 << 28);
    wait_cycles(warmup);
    open_window();
    wait_cycles(cycles);
    close_window();
    $display("[cycle %0d] window %s: %0d cycles measured", cycle, label, window_end - window_start);
  endtask

  // Break the window's payload slots down by the slot monitor's causes
  function automatic void report_slots(string label, int d, bit with_target);
    longint flits, total, used, no_msg, credit, replay_full, replayed, control;
    flits = longint'(mon_end[d].flits - mon_start[d].flits);
    used = longint'(mon_end[d].slots_msg - mon_start[d].slots_msg);
    no_msg = longint'(mon_end[d].slots_no_msg - mon_start[d].slots_no_msg);
    credit = longint'(mon_end[d].slots_credit - mon_start[d].slots_credit);
    replay_full = longint'(mon_end[d].slots_replay_full - mon_start[d].slots_replay_full);
    replayed = longint'(mon_end[d].slots_replayed - mon_start[d].slots_replayed);
    control = longint'(mon_end[d].slots_control - mon_start[d].slots_control);
    total = 15 * flits;
    if (flits == 0) fail($sformatf("%s: no flits counted on %0d->%0d", label, d, 1 - d));
    if (used + no_msg + credit + replay_full + replayed + control != total)
      fail($sformatf(
           "%s: slot monitor classes of %0d->%0d sum to %0d slots, %0d flits carry %0d",
           label,
           d,
           1 - d,
           used + no_msg + credit + replay_full + replayed + control,
           flits,
           total
           ));
    $display(
        "FIGURE %s slots %0d->%0d over %0d flits: messages %0.2f%%, no message %0.2f%%, no credit %0.2f%%, replay buffer full %0.2f%%, replayed %0.2f%%, control flits %0.2f%%",
        label, d, 1 - d, flits, percent(used, total), percent(no_msg, total), percent(credit, total
        ), percent(replay_full, total), percent(replayed, total), percent(control, total));
    $display("FIGURE %s channel %0d->%0d: %0d flits (%0d data, %0d idle, %0d credit, %0d sync)",
             label, d, 1 - d, cstat[d].flits, cstat[d].data_flits, cstat[d].idle_flits,
             cstat[d].credit_flits, cstat[d].sync_flits);
    $display(
        "FIGURE %s stream ready low while valid, %0d->%0d, cycles per VC: %0d %0d %0d %0d %0d %0d %0d %0d",
        label, d, 1 - d, tx_stall[d][0], tx_stall[d][1], tx_stall[d][2], tx_stall[d][3],
        tx_stall[d][4], tx_stall[d][5], tx_stall[d][6], tx_stall[d][7]);
    if (with_target)
      figure_min($sformatf("%s flit capacity used %0d->%0d", label, d, 1 - d), used, total,
                 CAPACITY_TARGET);
  endfunction

  function automatic void report_cover(bit required);
    longint flit_type[5];
    for (int k = 0; k < 5; k++)
    flit_type[k] = flit_cover[0].flit_type[k] + flit_cover[1].flit_type[k];
    $display(
        "COVER messages: %0d read requests, %0d write requests, %0d read responses, %0d write responses",
        cover_op[0], cover_op[1], cover_op[2], cover_op[3]);
    $display("COVER messages: %0d with no strobe slot, %0d with one, %0d with two",
             cover_strobe[0], cover_strobe[1], cover_strobe[2]);
    $display("COVER messages: %0d of one beat, %0d of two, %0d of three", cover_beats[1],
             cover_beats[2], cover_beats[3]);
    $display("COVER flits: %0d idle, %0d data, %0d credit, %0d sync, %0d init", flit_type[0],
             flit_type[1], flit_type[2], flit_type[3], flit_type[4]);
    $display("COVER headers continued into the next flit: %0d",
             flit_cover[0].continued + flit_cover[1].continued);
    if (!required) return;
    for (int k = 0; k < 4; k++)
    if (cover_op[k] == 0) fail($sformatf("cover: no message with opcode %0d", k));
    for (int k = 0; k < 3; k++)
    if (cover_strobe[k] == 0) fail($sformatf("cover: no message with %0d strobe slots", k));
    for (int k = 1; k < 4; k++)
    if (cover_beats[k] == 0) fail($sformatf("cover: no message of %0d beats", k));
    if (flit_cover[0].continued + flit_cover[1].continued == 0)
      fail("cover: no message continued into the next flit");
  endfunction

  // Checks after the traffic has drained
  task automatic final_checks(bit lossless);
    bit [31:0] value;
    bit [31:0] count [6];
    wait_cycles(200);
    check_drained();
    for (int i = 0; i < NUM_INST; i++) begin
      apb_read(i, REG_LINK_STATUS, value);
      if (value[2:0] != 3'b001)
        fail($sformatf("instance %0d: LINK_STATUS %h at the end", i, value));
      read_counters(i, count);
      $display(
          "FIGURE %s instance %0d counters: CRC %0d, SEQ %0d, REPLAY %0d, TIMEOUT %0d, SYNC %0d, PROTOCOL %0d",
          test_name, i, count[0], count[1], count[2], count[3], count[4], count[5]);
      if (count[4] != 0 || count[5] != 0)
        fail($sformatf("instance %0d: CNT_SYNC %0d, CNT_PROTOCOL %0d", i, count[4], count[5]));
      if (lossless) begin
        for (int c = 0; c < 6; c++)
        if (count[c] != 0)
          fail($sformatf(
               "instance %0d: error counter at %h reads %0d on a lossless link",
               i,
               REG_CNT_CRC + 12'(4 * c),
               count[c]
               ));
        apb_read(i, REG_IRQ_STATUS, value);
        if (value[7:0] != 0 || !value[IRQ_LINK_UP])
          fail($sformatf("instance %0d: IRQ_STATUS %h, expected only LINK_UP", i, value));
      end
    end
    for (int i = 0; i < NUM_INST; i++) begin
      int taken = 0, arrived = 0, lost = 0;
      for (int v = 0; v < NUM_VC; v++) begin
        taken += accepted[i][v];
        arrived += delivered[i][v];
        lost += lost_in_reset[i][v];
      end
      $display(
          "FIGURE %s messages %0d->%0d: %0d taken, %0d delivered in order and intact, %0d lost with a reset",
          test_name, i, 1 - i, taken, arrived, lost);
    end
  endtask

  // Use case 1: random messages on every VC of both instances
  task automatic test_uc1();
    set_sinks(85);
    set_gaps(10);
    reset_both(20);
    bring_up();
    run_phase(test_name, '1, '1, msgs);
    final_checks(1'b1);
    report_cover(1'b1);
    report_slots(test_name, 0, 1'b1);
    report_slots(test_name, 1, 1'b1);
  endtask

  // Corrupt the next flits of the given types on both directions
  task automatic corrupt_next(bit [7:0] types, int count, int limit);
    fork
      begin
        longint deadline;
        deadline = cycle + longint'(limit);
        $display("[cycle %0d] corrupting the next %0d flits of types %b in each direction", cycle,
                 count, types);
        for (int d = 0; d < NUM_INST; d++) begin
          ccfg[d].corrupt_types = types;
          ccfg[d].corrupt_run   = count;
        end
        while ((ccfg[0].corrupt_run > 0 || ccfg[1].corrupt_run > 0) && cycle < deadline)
        @(negedge clk);
        for (int d = 0; d < NUM_INST; d++) begin
          ccfg[d].corrupt_types = 8'hFF;
          ccfg[d].corrupt_run   = 0;
        end
      end
    join_none
  endtask

  task automatic drop_later(int dir, int after);
    fork
      begin
        wait_cycles(after);
        if (ccfg[dir].corrupt_one_in != 0) begin
          $display("[cycle %0d] dropping a burst of %0d flits on %0d->%0d", cycle,
                   ccfg[dir].drop_burst, dir, 1 - dir);
          ccfg[dir].drop_now = 1'b1;
        end
      end
    join_none
  endtask

  // Use case 2: random messages over a channel that corrupts and drops flits
  task automatic test_uc2();
    int after_up[NUM_INST];
    bit [31:0] count[NUM_INST][6];
    bit [31:0] status;
    longint crc_sum = 0, replay_sum = 0;
    set_sinks(85);
    set_gaps(10);
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].corrupt_one_in = 1000;
      ccfg[d].drop_one_in = 20000;
      ccfg[d].drop_burst = 8;
      ccfg[d].corrupt_types = 8'h10;
      ccfg[d].corrupt_run = 1;
    end
    reset_both(20);
    bring_up();
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].corrupt_types = 8'hFF;
      ccfg[d].corrupt_run = 0;
      after_up[d] = cstat[d].corrupted;
    end

    // Force drop bursts and a corrupted sync flit in each direction
    drop_later(0, 2000);
    drop_later(1, 3500);
    drop_later(0, 7000);
    drop_later(1, 8500);
    fork
      begin
        wait_cycles(4000);
        corrupt_next(8'h08, 1, 3000);
      end
    join_none

    run_phase(test_name, '1, '1, msgs);
    for (int d = 0; d < NUM_INST; d++) begin
      longint used, total;
      report_slots(test_name, d, 1'b0);
      used  = longint'(mon_end[d].slots_msg - mon_start[d].slots_msg);
      total = 15 * longint'(mon_end[d].flits - mon_start[d].flits);
      figure_min($sformatf(
                 "%s throughput %0d->%0d (new message slots per payload slot)", test_name, d, 1 - d
                 ), used, total, LOSSY_TARGET);
      $display("FIGURE %s channel %0d->%0d: %0d replays, %0d flits resent, %0d syncs checked",
               test_name, d, 1 - d, cstat[d].replays, cstat[d].replayed_flits,
               cstat[d].syncs_checked);
    end

    // Lower the credit threshold so standalone credit flits are sent, and corrupt one each way
    write_both(REG_CREDIT_CFG, 32'h0004_0002);
    corrupt_next(8'h04, 1, 8000);
    run_phase("standalone credit flits under loss", '1, '1, msgs / 4);
    write_both(REG_CREDIT_CFG, 32'h0020_0010);
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].corrupt_one_in = 0;
      ccfg[d].drop_one_in = 0;
      ccfg[d].corrupt_run = 0;
      ccfg[d].drop_now = 1'b0;
    end
    wait_cycles(ccfg[0].latency + ccfg[1].latency + 100);

    // Error counters against the faults the channel injected
    for (int i = 0; i < NUM_INST; i++) begin
      read_counters(i, count[i]);
      $display(
          "FIGURE %s channel %0d->%0d: %0d flits corrupted (idle %0d, data %0d, credit %0d, sync %0d, init %0d), %0d dropped, %0d data flits lost",
          test_name, 1 - i, i, cstat[1-i].corrupted, cstat[1-i].corrupted_type[0],
          cstat[1-i].corrupted_type[1], cstat[1-i].corrupted_type[2], cstat[1-i].corrupted_type[3],
          cstat[1-i].corrupted_type[4], cstat[1-i].dropped, cstat[1-i].lost_data);
      crc_sum += count[i][0];
      replay_sum += count[i][2];
      if (count[i][0] > 32'(cstat[1-i].corrupted) ||
          count[i][0] < 32'(cstat[1-i].corrupted - after_up[1-i]))
        fail($sformatf(
             "instance %0d: CNT_CRC %0d, but the channel corrupted %0d flits toward it (%0d after link up)",
             i,
             count[i][0],
             cstat[1-i].corrupted,
             cstat[1-i].corrupted - after_up[1-i]
             ));
      if (cstat[i].lost_data > 0 && count[i][2] == 0)
        fail($sformatf(
             "instance %0d: %0d of its data flits were lost and CNT_REPLAY is 0",
             i,
             cstat[i].lost_data
             ));
      apb_read(i, REG_IRQ_STATUS, status);
      if (status[IRQ_LINK_FAIL] || status[IRQ_PEER_RESET])
        fail($sformatf("instance %0d: IRQ_STATUS %h shows a link failure or a peer reset", i, status
             ));
      if (status[IRQ_CRC] != (count[i][0] != 0))
        fail($sformatf(
             "instance %0d: IRQ_STATUS %h disagrees with CNT_CRC %0d", i, status, count[i][0]));
    end
    if (crc_sum == 0 || replay_sum == 0)
      fail($sformatf("no CRC error or no replay was seen (%0d, %0d)", crc_sum, replay_sum));
    for (int k = 0; k < 5; k++)
      if (cstat[0].corrupted_type[k] + cstat[1].corrupted_type[k] == 0)
        fail($sformatf("no flit of type %0d was corrupted: corner not reached", k));

    final_checks(1'b0);
    report_cover(1'b0);
  endtask

  // Use case 3: one consumer stalls while the other VCs run
  task automatic test_uc3(int stalled, int cap, int window);
    longint base_slots[NUM_VC], stall_slots[NUM_VC];
    real share;
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    apb_write(0, REG_VC_CAP + 12'(4 * stalled), 32'(cap));

    // Measure each VC's fair share with the stalled VC's source idle
    saturate_window($sformatf("fair share, VC %0d idle", stalled), 2'b01, ~NUM_VC'(1 << stalled),
                    1500, window);
    for (int v = 0; v < NUM_VC; v++) base_slots[v] = window_slots[0][v];
    report_slots("uc3 fair share", 0, 1'b0);

    // Hold one VC's consumer at instance 1, start its source and measure the others
    $display("[cycle %0d] holding stream ready low on VC %0d of instance 1", cycle, stalled);
    kcfg[1][stalled].hold = 1'b1;
    start_sources(2'b01, NUM_VC'(1 << stalled), 1 << 28);
    wait_cycles(3000);
    open_window();
    wait_cycles(window);
    close_window();
    for (int v = 0; v < NUM_VC; v++) stall_slots[v] = window_slots[0][v];
    report_slots("uc3 stalled", 0, 1'b0);
    $display(
        "FIGURE uc3 VC %0d at instance 1: peak %0d slots, %0d held now, limit %0d (reserved %0d + cap %0d)",
        stalled, mon[1].peak_vc[stalled], mon[1].vc_occ[stalled], RES_SLOTS + cap, RES_SLOTS, cap);
    if (mon[1].peak_vc[stalled] > 64'(RES_SLOTS + cap))
      fail($sformatf(
           "stalled VC %0d held %0d slots, over its reserved pool and cap of %0d",
           stalled,
           mon[1].peak_vc[stalled],
           RES_SLOTS + cap
           ));
    if (mon[1].vc_occ[stalled] < 64'(cap))
      fail($sformatf(
           "stalled VC %0d holds only %0d slots: its cap of %0d was not reached",
           stalled,
           mon[1].vc_occ[stalled],
           cap
           ));
    if (stall_slots[stalled] != 0)
      fail($sformatf(
           "stalled VC %0d delivered %0d slots with its ready low", stalled, stall_slots[stalled]));

    // Compare each running VC with its own slots in the fair-share window
    for (int v = 0; v < NUM_VC; v++) begin
      if (v == stalled) continue;
      share = percent(stall_slots[v], base_slots[v]);
      $display(
          "FIGURE uc3 VC %0d: %0d slots in %0d cycles with VC %0d stalled, fair share %0d slots (VC %0d idle): %0.2f%% of fair share, target >= %0.0f%%: %s",
          v, stall_slots[v], window, stalled, base_slots[v], stalled, share, FAIR_SHARE_TARGET,
          (base_slots[v] > 0 && share >= FAIR_SHARE_TARGET) ? "met" : "MISS");
    end

    // Release the stalled consumer and let everything arrive
    stop_sources();
    kcfg[1][stalled].hold = 1'b0;
    $display("[cycle %0d] VC %0d released", cycle, stalled);
    drain("uc3 release");
    final_checks(1'b1);
  endtask

  // Use case 4: saturated VCs 0 to 3 with weights 1:1:2:4
  task automatic test_uc4(int window);
    int weight[4] = '{1, 1, 2, 4};
    longint total = 0;
    real share, expected, deviation;
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    apb_write(0, REG_VC_WEIGHT_LO, {8'(weight[3]), 8'(weight[2]), 8'(weight[1]), 8'(weight[0])});
    $display(
        "%s settings: VC_WEIGHT_LO %h on instance 0, every other register at its reset value (VC_CAP %0d)",
        test_name, {8'(weight[3]), 8'(weight[2]), 8'(weight[1]), 8'(weight[0])}, 7552);
    saturate_window("weights 1:1:2:4", 2'b01, 8'h0F, 2000, window);
    for (int v = 0; v < 4; v++) total += window_slots[0][v];
    report_slots("uc4", 0, 1'b0);
    for (int v = 0; v < 4; v++) begin
      share = percent(window_slots[0][v], total);
      expected = 100.0 * real'(weight[v]) / 8.0;
      deviation = 100.0 * (share - expected) / expected;
      $display(
          "FIGURE uc4 VC %0d weight %0d: %0.2f%% of message slots (%0d of %0d) in %0d cycles, expected %0.2f%%, off by %0.2f points (%0.2f%% of its share), target within %0.0f%% of its share: %s",
          v, weight[v], share, window_slots[0][v], total, window, expected, share - expected,
          deviation, WEIGHT_TOLERANCE,
          (deviation <= WEIGHT_TOLERANCE && deviation >= -WEIGHT_TOLERANCE) ? "met" : "MISS");
    end
    stop_sources();
    drain("uc4");
    final_checks(1'b1);
  endtask

  // Use case 5: bidirectional saturation, credit flits and credit delay
  task automatic test_uc5(int window);
    longint pending = 0;
    set_sinks(100);
    set_gaps(0);
    reset_both(20);
    bring_up();
    start_sources('1, '1, 1 << 28);
    wait_cycles(1500);
    clear_credit_delay();
    track_credit = 1'b1;
    open_window();
    wait_cycles(window);
    close_window();
    stop_sources();
    drain("uc5");
    wait_cycles(ccfg[0].latency + ccfg[1].latency + 1000);
    track_credit = 1'b0;
    for (int d = 0; d < NUM_INST; d++) begin
      report_slots("uc5", d, 1'b0);
      figure_min($sformatf("uc5 message slots %0d->%0d", d, 1 - d),
                 longint'(mon_end[d].slots_msg - mon_start[d].slots_msg),
                 15 * longint'(mon_end[d].flits - mon_start[d].flits), CAPACITY_TARGET);
    end
    for (int d = 0; d < NUM_INST; d++) begin
      real share;
      share = percent(cstat[1-d].credit_flits, cstat[1-d].flits);
      $display(
          "FIGURE uc5 standalone credit flits %0d->%0d (credits for %0d->%0d data): %0.3f%% (%0d of %0d), target <= %0.0f%%: %s",
          1 - d, d, d, 1 - d, share, cstat[1-d].credit_flits, cstat[1-d].flits, CREDIT_FLIT_TARGET,
          (cstat[1-d].flits > 0 && share <= CREDIT_FLIT_TARGET) ? "met" : "MISS");
    end
    for (int d = 0; d < NUM_INST; d++) begin
      for (int v = 0; v < NUM_VC; v++)
      for (int p = 0; p < 2; p++) pending += freed_marks[d][v][p].size();
      if (credit_delay_count[d] == 0)
        fail($sformatf("uc5: no freed slot of %0d->%0d was matched", d, 1 - d));
      $display(
          "FIGURE uc5 freed slot to credit %0d->%0d: largest %0d cycles, mean %0.1f over %0d updates, target <= %0d: %s",
          d, 1 - d, credit_delay_max[d],
          real'(credit_delay_sum[d]) / real'(credit_delay_count[d] > 0 ? credit_delay_count[d] : 1),
          credit_delay_count[d], CREDIT_DELAY_BASE + ccfg[d].latency,
          (credit_delay_count[d] > 0 && credit_delay_max[d] <= longint'(CREDIT_DELAY_BASE + ccfg[d].latency)) ? "met" : "MISS");
    end
    if (pending != 0)
      fail($sformatf(
           "uc5: %0d freed-slot counts were never credited back after the traffic stopped", pending
           ));
    final_checks(1'b1);
  endtask

  // Wait for a peer reset at the survivor, then let its older messages be lost
  task automatic await_peer_reset(int survivor);
    longint deadline;
    int marked;
    deadline = cycle + 2 * longint'(ccfg[0].latency + ccfg[1].latency) + 4000;
    while (irq[survivor] !== 1'b1 && cycle < deadline) @(negedge clk);
    if (irq[survivor] !== 1'b1) fail($sformatf("instance %0d saw no peer reset", survivor));
    marked = mark_may_lose(survivor, cycle);
    $display("[cycle %0d] instance %0d raised PEER_RESET, %0d of its messages may be lost with it",
             cycle, survivor, marked);
  endtask

  // Reset one instance with its survivor's interrupt set to PEER_RESET alone
  task automatic reset_one(int victim, int hold);
    int survivor, marked;
    longint init_before[NUM_INST];
    bit [31:0] value;
    survivor = 1 - victim;
    apb_write(survivor, REG_IRQ_STATUS, 32'h1FF);
    apb_write(survivor, REG_IRQ_ENABLE, 32'h1 << IRQ_PEER_RESET);
    credit_check_after = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int d = 0; d < NUM_INST; d++) init_before[d] = flit_cover[d].flit_type[4];
    @(negedge clk);
    #1;
    rst_n[victim] = 1'b0;
    marked = mark_may_lose(0, cycle) + mark_may_lose(1, cycle);
    $display("[cycle %0d] reset of instance %0d asserted, %0d messages in flight may be lost",
             cycle, victim, marked);
    wait_cycles(hold);
    @(negedge clk);
    #1;
    rst_n[victim] = 1'b1;
    $display("[cycle %0d] reset of instance %0d released", cycle, victim);
    apb_write(victim, REG_DIE_ID, 32'(die_id[victim]));
    apb_write(victim, REG_IRQ_ENABLE, 32'h1FF);
    await_peer_reset(survivor);
    wait_up(4 * (ccfg[0].latency + ccfg[1].latency) + 6000);
    for (int d = 0; d < NUM_INST; d++)
      if (flit_cover[d].flit_type[4] == init_before[d])
        fail($sformatf("no init flit was sent on %0d->%0d after the reset", d, 1 - d));
    apb_read(survivor, REG_IRQ_STATUS, value);
    if (!value[IRQ_PEER_RESET])
      fail($sformatf("instance %0d: IRQ_STATUS %h without PEER_RESET", survivor, value));
    apb_write(survivor, REG_IRQ_STATUS, 32'h1FF);
    apb_write(survivor, REG_IRQ_ENABLE, 32'h1FF);
  endtask

  // Watch for a link that goes down again after it came up
  task automatic check_stays_up(int cycles);
    bit [31:0] value;
    for (int i = 0; i < NUM_INST; i++) apb_write(i, REG_IRQ_STATUS, 32'h1FF);
    wait_cycles(cycles);
    for (int i = 0; i < NUM_INST; i++) begin
      apb_read(i, REG_IRQ_STATUS, value);
      if (value[IRQ_PEER_RESET] || value[IRQ_LINK_FAIL])
        fail($sformatf("instance %0d: IRQ_STATUS %h after the link came up again", i, value));
      apb_read(i, REG_LINK_STATUS, value);
      if (value[2:0] != 3'b001)
        fail($sformatf("instance %0d: LINK_STATUS %h after the link came up again", i, value));
    end
  endtask

  task automatic check_reset_counters();
    bit [31:0] count[6];
    for (int i = 0; i < NUM_INST; i++) begin
      read_counters(i, count);
      if (count[0] != 0 || count[4] != 0 || count[5] != 0)
        fail($sformatf(
             "instance %0d: CNT_CRC %0d, CNT_SYNC %0d, CNT_PROTOCOL %0d after resets on a clean channel",
             i,
             count[0],
             count[4],
             count[5]
             ));
    end
  endtask

  // Reset values of the registers, read right after a reset
  task automatic check_reset_values(int inst);
    bit [11:0] addr[$];
    bit [31:0] expect_value[$];
    bit [31:0] value;
    addr = '{
        12'h000,
        12'h00C,
        12'h010,
        12'h014,
        12'h020,
        12'h024,
        12'h028,
        12'h070,
        12'h074,
        12'h078,
        12'h07C,
        12'h080
    };
    expect_value = '{
        ID_VALUE,
        0,
        0,
        0,
        32'h0101_0101,
        32'h0101_0101,
        32'h0101_0101,
        32'h0020_0010,
        512,
        1500,
        8,
        1024
    };
    for (int v = 0; v < NUM_VC; v++) begin
      addr.push_back(REG_VC_CAP + 12'(4 * v));
      expect_value.push_back(7552);
    end
    for (int c = 0; c < 4; c++) begin
      addr.push_back(12'h060 + 12'(4 * c));
      expect_value.push_back(256);
    end
    for (int c = 0; c < 6; c++) begin
      addr.push_back(REG_CNT_CRC + 12'(4 * c));
      expect_value.push_back(0);
    end
    foreach (addr[k]) begin
      apb_read(inst, addr[k], value);
      if (value != expect_value[k])
        fail($sformatf(
             "instance %0d: register %h reads %h after reset, expected %h",
             inst,
             addr[k],
             value,
             expect_value[k]
             ));
    end
    apb_read(inst, REG_LINK_STATUS, value);
    if (value != 32'h2)
      fail($sformatf("instance %0d: LINK_STATUS %h right after reset, expected 2", inst, value));
    $display("[cycle %0d] instance %0d: %0d reset values checked", cycle, inst, addr.size() + 1);
  endtask

  // Resets with no traffic: both, then each side alone
  task automatic test_reset_alone();
    bit [31:0] value;
    set_sinks(85);
    set_gaps(10);
    reset_both(20);
    check_reset_values(0);
    check_reset_values(1);
    bring_up();
    run_phase("traffic after reset of both", '1, '1, msgs);
    for (int victim = 1; victim >= 0; victim--) begin
      apb_write(victim, REG_VC_WEIGHT_HI, 32'h0403_0201);
      apb_write(1 - victim, REG_VC_WEIGHT_HI, 32'h0201_0403);
      wait_cycles(500);
      reset_one(victim, 30);
      apb_read(victim, REG_VC_WEIGHT_HI, value);
      if (value != 32'h0101_0101)
        fail($sformatf("instance %0d: VC_WEIGHT_HI %h after its reset", victim, value));
      apb_read(1 - victim, REG_VC_WEIGHT_HI, value);
      if (value != 32'h0201_0403)
        fail($sformatf("instance %0d: VC_WEIGHT_HI %h changed by the peer reset", 1 - victim, value
             ));
      apb_write(1 - victim, REG_VC_WEIGHT_HI, 32'h0101_0101);
      check_stays_up(2 * latency + 1500);
      run_phase($sformatf("traffic after reset of instance %0d", victim), '1, '1, msgs);
    end
    check_reset_counters();
    final_checks(1'b0);
    $display("FIGURE %s: %0d cycles of reset checked for quiet ports", test_name,
             reset_cycles_checked);
  endtask

  // One side reset twice under traffic, then clean traffic
  task automatic test_reset_midtraffic();
    set_sinks(85);
    set_gaps(10);
    reset_both(20);
    bring_up();
    start_sources('1, '1, 1 << 28);
    for (int round = 0; round < 2; round++) begin
      wait_cycles(3000);
      if (pending_msgs() == 0) fail("no message in flight when the reset was asserted");
      reset_one(1 - round, 40 + 7 * round);
      check_stays_up(2 * latency + 1500);
    end
    stop_sources();
    drain("traffic across the resets");
    check_drained();
    check_reset_counters();
    run_phase("clean traffic after the resets", '1, '1, msgs);
    check_reset_counters();
    final_checks(1'b0);
    report_slots("after the resets", 0, 1'b0);
    report_slots("after the resets", 1, 1'b0);
  endtask

  // Stop every receive stream of instance 0 on a beat inside a message, then reset instance 1
  task automatic test_reset_open_msg();
    bit [NUM_VC-1:0] held;
    longint deadline;
    set_sinks(85);
    set_gaps(10);
    reset_both(20);
    bring_up();
    start_sources('1, '1, 1 << 28);
    wait_cycles(2000);

    // Hold a sink only while its ready is low, so the waiting beat is not taken
    held = '0;
    deadline = cycle + 20000;
    while (held != '1 && cycle < deadline) begin
      @(negedge clk);
      for (int v = 0; v < NUM_VC; v++)
      if (!held[v] && g_inst[0].sw_rx_valid[v] === 1'b1 && g_inst[0].sw_rx_eop[v] === 1'b0 &&
          g_inst[0].sw_rx_ready[v] === 1'b0) begin
        kcfg[0][v].hold = 1'b1;
        held[v] = 1'b1;
      end
    end
    if (held != '1) fail($sformatf("instance 0: only VCs %b held inside a message", held));
    $display("[cycle %0d] every receive stream of instance 0 held on a beat inside a message",
             cycle);

    // Reset the peer and check that no waiting beat was withdrawn
    reset_one(1, 40);
    for (int v = 0; v < NUM_VC; v++)
      if (g_inst[0].sw_rx_valid[v] !== 1'b1)
        fail($sformatf("instance 0 VC %0d: beat withdrawn across the peer reset", v));
    $display("[cycle %0d] releasing the held receive streams of instance 0", cycle);
    for (int v = 0; v < NUM_VC; v++) kcfg[0][v].hold = 1'b0;

    check_stays_up(2 * latency + 1500);
    stop_sources();
    drain("traffic across the reset");
    check_drained();
    check_reset_counters();
    run_phase("clean traffic after the reset", '1, '1, msgs);
    check_reset_counters();
    final_checks(1'b0);
  endtask

  // Offer a message on every stream and a register read as reset ends
  task automatic first_cycle_round(int victim);
    bit [NUM_INST-1:0] hit;
    bit [31:0] id_value[NUM_INST];
    longint release_cycle, deadline;
    bit pcs_beat;
    int survivor, idx, marked;
    hit = (victim < 0) ? 2'b11 : 2'(1 << victim);
    survivor = (victim < 0) ? -1 : 1 - victim;
    if (survivor >= 0) begin
      apb_write(survivor, REG_IRQ_STATUS, 32'h1FF);
      apb_write(survivor, REG_IRQ_ENABLE, 32'h1 << IRQ_PEER_RESET);
    end
    credit_check_after = 64'h7FFF_FFFF_FFFF_FFFF;

    @(negedge clk);
    #1;
    for (int i = 0; i < NUM_INST; i++) if (hit[i]) rst_n[i] = 1'b0;
    marked = mark_may_lose(0, cycle) + mark_may_lose(1, cycle);
    $display("[cycle %0d] reset asserted on %s, %0d messages in flight may be lost", cycle,
             (victim < 0) ? "both instances" : $sformatf("instance %0d", victim), marked);
    stop_sources();
    wait_cycles(4);
    start_sources(hit, '1, 1);
    wait_cycles(8);
    for (int i = 0; i < NUM_INST; i++)
      if (hit[i] && (i == 0 ? g_inst[0].sw_tx_valid : g_inst[1].sw_tx_valid) !== 8'hFF)
        fail($sformatf("instance %0d: not every source offers a message in reset", i));

    // Time the release so that a beat 0 from the peer arrives in the first cycle
    if (victim >= 0) begin
      deadline = cycle + 2000;
      forever begin
        @(negedge clk);
        #1;
        idx = (survivor == 0) ? g_inst[0].u_channel.wr_ptr : g_inst[1].u_channel.wr_ptr;
        idx = (idx + 1 + 512 - ccfg[survivor].latency) % 512;
        if (survivor == 0 ? (g_inst[0].u_channel.ring_valid[idx] && g_inst[0].u_channel.ring[idx][1025])
                          : (g_inst[1].u_channel.ring_valid[idx] && g_inst[1].u_channel.ring[idx][1025]))
          break;
        if (cycle > deadline) begin
          fail("no beat 0 from the peer to time the release on");
          break;
        end
      end
    end else begin
      @(negedge clk);
      #1;
    end

    // Start the register read a cycle early, so its setup phase is the first cycle out of reset
    fork
      if (hit[0]) apb_read(0, REG_ID, id_value[0]);
      if (hit[1]) apb_read(1, REG_ID, id_value[1]);
      begin
        @(negedge clk);
        #1;
        for (int i = 0; i < NUM_INST; i++) if (hit[i]) rst_n[i] = 1'b1;
        release_cycle = cycle;
        @(posedge clk);
        pcs_beat = (victim >= 0) && rx_valid[survivor] === 1'b1 && rx_sof[survivor] === 1'b1;
      end
    join
    wait_cycles(4);
    $display("[cycle %0d] reset released at cycle %0d%s", cycle, release_cycle,
             pcs_beat ? ", with a beat 0 from the peer in the first cycle" : "");
    if (victim >= 0 && !pcs_beat) fail("the peer's beat 0 missed the first cycle after reset");
    for (int i = 0; i < NUM_INST; i++) begin
      if (!hit[i]) continue;
      if (id_value[i] != ID_VALUE)
        fail($sformatf(
             "instance %0d: ID read from the first cycle after reset gave %h", i, id_value[i]));
      if (apb_done_cycle(i) != release_cycle + 1 || apb_waits(i) != 0)
        fail($sformatf(
             "instance %0d: APB read set up in the first cycle after reset ended at cycle %0d with %0d wait states, expected cycle %0d",
             i,
             apb_done_cycle(
                 i
             ),
             apb_waits(
                 i
             ),
             release_cycle + 1
             ));
      // The beat was offered through reset, so it must be taken by the end of the first full cycle
      for (int v = 0; v < NUM_VC; v++)
      if (source_first_taken(i, v) < release_cycle || source_first_taken(i, v) > release_cycle + 1)
        fail($sformatf(
             "instance %0d VC %0d: first stream beat after reset taken at cycle %0d, expected %0d",
             i,
             v,
             source_first_taken(
                 i, v
             ),
             release_cycle + 1
             ));
    end
    apb_write(0, REG_DIE_ID, 32'(die_id[0]));
    apb_write(1, REG_DIE_ID, 32'(die_id[1]));
    for (int i = 0; i < NUM_INST; i++) if (hit[i]) apb_write(i, REG_IRQ_ENABLE, 32'h1FF);
    if (survivor >= 0) begin
      await_peer_reset(survivor);
      apb_write(survivor, REG_IRQ_STATUS, 32'h1FF);
      apb_write(survivor, REG_IRQ_ENABLE, 32'h1FF);
    end
    wait_up(4 * (ccfg[0].latency + ccfg[1].latency) + 6000);
  endtask

  task automatic test_reset_first_cycle();
    set_sinks(100);
    set_gaps(0);
    first_cycle_round(-1);
    run_phase("traffic after reset of both", '1, '1, msgs);
    for (int victim = 1; victim >= 0; victim--) begin
      start_sources('1, '1, 1 << 28);
      wait_cycles(1500);
      first_cycle_round(victim);
      stop_sources();
      drain($sformatf("traffic across the reset of instance %0d", victim));
      run_phase($sformatf("traffic after reset of instance %0d", victim), '1, '1, msgs);
    end
    check_reset_counters();
    final_checks(1'b0);
    $display("FIGURE %s: %0d cycles of reset checked for quiet ports", test_name,
             reset_cycles_checked);
  endtask

  `include "dv/tb/tbl_tb_sw_fault_tests.svh"
  `include "dv/tb/tbl_tb_sw_share_tests.svh"
  `include "dv/tb/tbl_tb_sw_fill_tests.svh"
  `include "dv/tb/tbl_tb_sw_review_tests.svh"
  `include "dv/tb/tbl_tb_sw_kept_full_tests.svh"

  initial begin
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    #1;
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("latency=%d", latency));
    if (latency < 2 || latency > 500) begin
      $display("%s: FAIL (latency %0d outside 2 to 500)", test_name, latency);
      $fatal(1, "bad latency");
    end
    die_id[0] = 8'h31;
    die_id[1] = 8'h42;
    for (int i = 0; i < NUM_INST; i++) begin
      ccfg[i] = default_chan_cfg();
      ccfg[i].latency = latency;
      for (int v = 0; v < NUM_VC; v++) begin
        scfg[i][v] = default_src_cfg();
        kcfg[i][v] = default_sink_cfg();
      end
    end
    crc_init();

    watchdog = 120000;
    case (test_name)
      "sw_uc1": msgs = 1200;
      "sw_uc2": msgs = 1000;
      "sw_uc3": msgs = 0;
      "sw_uc4": begin
        window   = 100000;
        watchdog = 140000;
      end
      "sw_uc5": window = 8000;
      "sw_share_random": watchdog = 140000;
      "sw_fill_short_w62_l400", "sw_fill_short_w62_l100": begin
        window   = 30000;
        watchdog = 80000;
      end
      "sw_share_paced_223": begin
        window   = 30000;
        watchdog = 80000;
      end
      "sw_weight_62_kept_full_l100": watchdog = 60000;
      "sw_weight_255_3_17_kept_full": watchdog = 90000;
      "sw_reset_alone": msgs = 200;
      "sw_reset_midtraffic": msgs = 300;
      "sw_reset_first_cycle": msgs = 200;
      "sw_reset_open_msg": msgs = 200;
      default: ;
    endcase
    void'($value$plusargs("msgs=%d", msgs));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("max_printed=%d", max_printed));
    $display(
        "%s: seed %0d, latency %0d, %0d messages per VC, window %0d cycles, watchdog %0d cycles",
        test_name, seed_value(), latency, msgs, window, watchdog);

    configured = 1'b1;
  end

  // Tests
  `TBL_TEST("sw_uc1", test_uc1())
  `TBL_TEST("sw_uc2", test_uc2())
  `TBL_TEST("sw_uc3", test_uc3(2, 512, window))
  `TBL_TEST("sw_uc4", test_uc4(window))
  `TBL_TEST("sw_uc5", test_uc5(window))
  `TBL_TEST("sw_reset_alone", test_reset_alone())
  `TBL_TEST("sw_reset_midtraffic", test_reset_midtraffic())
  `TBL_TEST("sw_reset_first_cycle", test_reset_first_cycle())
  `TBL_TEST("sw_reset_open_msg", test_reset_open_msg())
  `TBL_TEST("sw_weight_zero_vc2", test_fault_weights(8'h0F, 32'h0100_0101, 32'h0101_0101, 9, 2000,
                                                     6000))
  `TBL_TEST("sw_weight_zero_vc1", test_fault_weights(8'h0F, 32'h0101_0001, 32'h0101_0101, 9, 2000,
                                                     6000))
  `TBL_TEST("sw_weight_zero_vc6", test_fault_weights(8'hF0, 32'h0101_0101, 32'h0100_0101, 9, 2000,
                                                     6000))
  `TBL_TEST("sw_weight_equal_17", test_fault_weights(8'h0F, 32'h0101_0101, 32'h0101_0101, 16, 2000,
                                                     40000))
  `TBL_TEST("sw_weight_64", test_fault_weights(8'h0F, 32'h4040_4040, 32'h0101_0101, 9, 2000, 40000))
  `TBL_TEST("sw_weight_100_200_50_25", test_fault_weights(8'h0F, 32'h1932_C864, 32'h0101_0101, 9,
                                                          2000, 40000))
  `TBL_TEST("sw_weight_3_2", test_fault_weights(8'h03, 32'h0101_0203, 32'h0101_0101, 9, 2000, 20000
            ))
  `TBL_TEST("sw_weight_255_3", test_fault_weights(8'hFF, 32'h0303_03FF, 32'h0303_0303, 9, 2000,
                                                  10000))
  `TBL_TEST("sw_weight_change", test_fault_weight_change(8'hFF, 32'h0303_03FF, 32'h0303_0303,
                                                         32'h0101_0101, 32'h8080_8080, 9, 2000,
                                                         10000, 60000))
  `TBL_TEST("sw_read_charge", test_fault_read_charge(2000, 10000))
  `TBL_TEST("sw_weight_128_1_fill", test_fault_fill(32'h0101_0180, 4, 2000, 20000))
  `TBL_TEST("sw_malformed_length", test_malformed(1))
  `TBL_TEST("sw_malformed_strobe_extra", test_malformed(2))
  `TBL_TEST("sw_malformed_strobe_full", test_malformed(3))
  `TBL_TEST("sw_malformed_strobe_short", test_malformed(4))
  `TBL_TEST("sw_rx_overrun", test_overrun())
  `TBL_TEST("sw_restart_flush", test_restart_flush(16))
  `TBL_TEST("sw_cap_lowered", test_cap_lowered())
  `TBL_TEST("sw_share_random", test_share_random())
  `TBL_TEST("sw_fill_short_w62_l400", test_fill_short_w62_l400())
  `TBL_TEST("sw_fill_short_w62_l100", test_fill_short_w62_l100())
  `TBL_TEST("sw_weight_255_3_17", test_review_weight_255_3_17())
  `TBL_TEST("sw_share_paced_223", test_review_share_paced_223())
  `TBL_TEST("sw_weight_62_kept_full_l100", test_weight_62_kept_full_l100())
  `TBL_TEST("sw_weight_255_3_17_kept_full", test_weight_255_3_17_kept_full())
  `TBL_TEST_UNKNOWN

endmodule
