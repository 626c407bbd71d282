// APB register unit test

`timescale 1ns / 1ps

module tb_apb_regs;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int NUM_CNT = 6;
  localparam int NUM_IRQ = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [63:0] cfg_vc_weight;
  logic [31:0] cfg_port_weight;
  logic [103:0] cfg_vc_cap;
  logic [35:0] cfg_class_limit;
  logic [7:0] cfg_credit_thresh;
  logic [7:0] cfg_credit_timer;
  logic [15:0] cfg_sync_interval;
  logic [15:0] cfg_replay_timeout;
  logic [7:0] cfg_retry_limit;
  logic [15:0] cfg_init_quiet;
  logic [7:0] cfg_die_id;
  logic cfg_restart;
  logic st_up = 1'b0;
  logic st_initializing = 1'b0;
  logic st_failed = 1'b0;
  logic [7:0] ev = '0;

  int seed = 1;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  bit events_on = 1'b0;
  int ev_rate = 8;

  tbl_apb_regs dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .cfg_vc_weight     (cfg_vc_weight),
      .cfg_port_weight   (cfg_port_weight),
      .cfg_vc_cap        (cfg_vc_cap),
      .cfg_class_limit   (cfg_class_limit),
      .cfg_credit_thresh (cfg_credit_thresh),
      .cfg_credit_timer  (cfg_credit_timer),
      .cfg_sync_interval (cfg_sync_interval),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retry_limit   (cfg_retry_limit),
      .cfg_init_quiet    (cfg_init_quiet),
      .cfg_die_id        (cfg_die_id),
      .cfg_restart       (cfg_restart),
      .st_up             (st_up),
      .st_initializing   (st_initializing),
      .st_failed         (st_failed),
      .ev_crc            (ev[0]),
      .ev_seq            (ev[1]),
      .ev_replay         (ev[2]),
      .ev_timeout        (ev[3]),
      .ev_sync           (ev[4]),
      .ev_protocol       (ev[5]),
      .ev_link_fail      (ev[6]),
      .ev_peer_reset     (ev[7])
  );

  always #1.111 clk = ~clk;

  // Assert reset with an edge, so asynchronous resets act before the first clock
  initial #0.1 rst_n = 1'b0;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("tb_apb_regs: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_apb_regs: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the register map, fed from the pins
  // ---------------------------------------------------------------------------

  bit [7:0] m_die;
  bit [8:0] m_irq_st;
  bit [8:0] m_irq_en;
  bit [31:0] m_vcw_lo;
  bit [31:0] m_vcw_hi;
  bit [31:0] m_portw;
  bit [12:0] m_cap[8];
  bit [8:0] m_limit[4];
  bit [7:0] m_thresh;
  bit [7:0] m_timer;
  bit [15:0] m_sync;
  bit [15:0] m_replay;
  bit [7:0] m_retry;
  bit [15:0] m_quiet;
  bit [31:0] m_cnt[NUM_CNT];
  bit m_up;
  bit m_restart;
  bit [31:0] m_exp_rdata;
  bit m_exp_err;
  int m_restarts = 0;

  function automatic void model_reset();
    m_die = 8'd0;
    m_irq_st = '0;
    m_irq_en = '0;
    m_vcw_lo = 32'h0101_0101;
    m_vcw_hi = 32'h0101_0101;
    m_portw = 32'h0101_0101;
    foreach (m_cap[i]) m_cap[i] = 13'd7552;
    foreach (m_limit[i]) m_limit[i] = 9'd256;
    m_thresh = 8'd16;
    m_timer  = 8'd32;
    m_sync   = 16'd512;
    m_replay = 16'd1500;
    m_retry  = 8'd8;
    m_quiet  = 16'd1024;
    foreach (m_cnt[i]) m_cnt[i] = '0;
    m_up = 1'b0;
    m_restart = 1'b0;
  endfunction

  function automatic bit mapped(input bit [11:0] a);
    case (a)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028,
      12'h070, 12'h074, 12'h078, 12'h07C, 12'h080:
      return 1'b1;
      default: ;
    endcase
    if (a >= 12'h040 && a <= 12'h05C && a[1:0] == 2'b00) return 1'b1;
    if (a >= 12'h060 && a <= 12'h06C && a[1:0] == 2'b00) return 1'b1;
    if (a >= 12'h100 && a <= 12'h114 && a[1:0] == 2'b00) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit [31:0] model_read(input bit [11:0] a);
    if (!mapped(a)) return 32'd0;
    if (a >= 12'h040 && a <= 12'h05C) return {19'd0, m_cap[(a-12'h040)>>2]};
    if (a >= 12'h060 && a <= 12'h06C) return {23'd0, m_limit[(a-12'h060)>>2]};
    if (a >= 12'h100) return m_cnt[(a-12'h100)>>2];
    case (a)
      12'h000: return 32'h5442_4C01;
      12'h004: return 32'd0;
      12'h008: return {29'd0, st_failed, st_initializing, st_up};
      12'h00C: return {24'd0, m_die};
      12'h010: return {23'd0, m_irq_st};
      12'h014: return {23'd0, m_irq_en};
      12'h020: return m_vcw_lo;
      12'h024: return m_vcw_hi;
      12'h028: return m_portw;
      12'h070: return {8'd0, m_timer, 8'd0, m_thresh};
      12'h074: return {16'd0, m_sync};
      12'h078: return {16'd0, m_replay};
      12'h07C: return {24'd0, m_retry};
      12'h080: return {16'd0, m_quiet};
      default: return 32'd0;
    endcase
  endfunction

  // Writable bits of each register
  function automatic bit [31:0] rw_mask(input bit [11:0] a);
    if (a >= 12'h040 && a <= 12'h05C) return 32'h0000_1FFF;
    if (a >= 12'h060 && a <= 12'h06C) return 32'h0000_01FF;
    case (a)
      12'h00C: return 32'h0000_00FF;
      12'h014: return 32'h0000_01FF;
      12'h020, 12'h024, 12'h028: return 32'hFFFF_FFFF;
      12'h070: return 32'h00FF_00FF;
      12'h074, 12'h078, 12'h080: return 32'h0000_FFFF;
      12'h07C: return 32'h0000_00FF;
      default: return 32'd0;
    endcase
  endfunction

  function automatic void model_write(input bit [11:0] a, input bit [31:0] d, input bit [3:0] s);
    bit [31:0] bm;
    bit [31:0] nv;
    bm = {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
    nv = (model_read(a) & ~(bm & rw_mask(a))) | (d & bm & rw_mask(a));
    if (a >= 12'h040 && a <= 12'h05C) m_cap[(a-12'h040)>>2] = nv[12:0];
    else if (a >= 12'h060 && a <= 12'h06C) m_limit[(a-12'h060)>>2] = nv[8:0];
    else if (a >= 12'h100 && a <= 12'h114) m_cnt[(a-12'h100)>>2] = '0;
    else
      case (a)
        12'h004: m_restart = s[0] & d[0];
        12'h00C: m_die = nv[7:0];
        12'h010: m_irq_st = m_irq_st & ~(d[8:0] & bm[8:0]);
        12'h014: m_irq_en = nv[8:0];
        12'h020: m_vcw_lo = nv;
        12'h024: m_vcw_hi = nv;
        12'h028: m_portw = nv;
        12'h070: begin
          m_thresh = nv[7:0];
          m_timer  = nv[23:16];
        end
        12'h074: m_sync = nv[15:0];
        12'h078: m_replay = nv[15:0];
        12'h07C: m_retry = nv[7:0];
        12'h080: m_quiet = nv[15:0];
        default: ;
      endcase
  endfunction

  // Compare outputs before the edge, then advance the model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit [103:0] cap_flat;
      bit [ 35:0] limit_flat;
      foreach (m_cap[i]) cap_flat[13*i+:13] = m_cap[i];
      foreach (m_limit[i]) limit_flat[9*i+:9] = m_limit[i];
      check(cfg_vc_weight == {m_vcw_hi, m_vcw_lo}, "cfg_vc_weight");
      check(cfg_port_weight == m_portw, "cfg_port_weight");
      check(cfg_vc_cap == cap_flat, "cfg_vc_cap");
      check(cfg_class_limit == limit_flat, "cfg_class_limit");
      check(cfg_credit_thresh == m_thresh && cfg_credit_timer == m_timer, "credit config");
      check(cfg_sync_interval == m_sync, "cfg_sync_interval");
      check(cfg_replay_timeout == m_replay && cfg_retry_limit == m_retry, "replay config");
      check(cfg_init_quiet == m_quiet && cfg_die_id == m_die, "quiet or die id");
      check(irq == |(m_irq_st & m_irq_en), $sformatf(
            "irq %0b, expected status %03h enable %03h", irq, m_irq_st, m_irq_en));
      check(cfg_restart == m_restart, "cfg_restart");
      if (cfg_restart) m_restarts++;
      m_restart = 1'b0;

      // Access phase
      if (psel && penable) begin
        check(pready == 1'b1, "pready low in access phase");
        check(pslverr == m_exp_err, $sformatf("pslverr %0b at %03h", pslverr, paddr));
        if (!pwrite) begin
          check(prdata == m_exp_rdata, $sformatf(
                "read %03h: got %08h expected %08h", paddr, prdata, m_exp_rdata));
        end
      end

      // Setup phase samples read data
      if (psel && !penable) begin
        m_exp_rdata = pwrite ? 32'd0 : model_read(paddr);
        m_exp_err   = !mapped(paddr);
      end

      // Counters, then writes, then events
      for (int i = 0; i < NUM_CNT; i++) begin
        if (ev[i] && m_cnt[i] != 32'hFFFF_FFFF) m_cnt[i]++;
      end
      if (psel && penable && pwrite && mapped(paddr)) begin
        if (paddr >= 12'h100 && paddr <= 12'h114)
          m_cnt[(paddr-12'h100)>>2] = {31'd0, ev[(paddr-12'h100)>>2]};
        else model_write(paddr, pwdata, pstrb);
      end
      m_irq_st |= {st_up & ~m_up, ev};
      m_up = st_up;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Random event pulses and status levels
  always @(posedge clk) begin
    if (events_on && rst_n) begin
      for (int i = 0; i < 8; i++) ev[i] <= ($urandom_range(ev_rate - 1) == 0);
      if ($urandom_range(63) == 0) st_up <= ~st_up;
      if ($urandom_range(31) == 0) st_initializing <= ~st_initializing;
      if ($urandom_range(31) == 0) st_failed <= ~st_failed;
    end
  end

  task automatic apb(input bit wr, input bit [11:0] a, input bit [31:0] d, input bit [3:0] s);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= wr;
    paddr <= a;
    pwdata <= wr ? d : 32'($urandom());
    pstrb <= wr ? s : 4'h0;
    pprot <= 3'($urandom());
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    repeat ($urandom_range(2)) @(posedge clk);
  endtask

  task automatic apb_back_to_back(input bit [11:0] a);
    // Setup of the next transfer directly after the access phase
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= a;
    pstrb <= 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    penable <= 1'b0;
    paddr   <= 12'h000;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  bit [11:0] all_regs[$];
  bit [11:0] a_list_unmapped[] = '{
      12'h018,
      12'h01C,
      12'h02C,
      12'h03C,
      12'h084,
      12'h0FC,
      12'h118,
      12'h11C,
      12'h200,
      12'hFFC
  };

  task automatic read_all();
    foreach (all_regs[i]) apb(1'b0, all_regs[i], '0, '0);
  endtask

  task automatic do_reset(input int hold);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (hold) begin
      @(negedge clk);
      check(pready == 1'b0 && cfg_restart == 1'b0 && irq == 1'b0, "output active in reset");
    end
    rst_n = 1'b1;
  endtask

  initial begin
    bit [11:0] a;
    bit [31:0] d;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_apb_regs: seed %0d", seed);

    all_regs = '{
        12'h000,
        12'h004,
        12'h008,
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
    for (int i = 0; i < 8; i++) all_regs.push_back(12'h040 + 12'(4 * i));
    for (int i = 0; i < 4; i++) all_regs.push_back(12'h060 + 12'(4 * i));
    for (int i = 0; i < NUM_CNT; i++) all_regs.push_back(12'h100 + 12'(4 * i));

    // Reset values, with an access in the first cycle after reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_apb_regs: reset values");
    apb(1'b0, 12'h000, '0, '0);
    read_all();

    // Read-write registers under random data and strobes
    $display("tb_apb_regs: read-write registers with byte strobes");
    repeat (300) begin
      a = all_regs[$urandom_range(all_regs.size()-1)];
      if (a == 12'h004 || a >= 12'h100) continue;
      apb(1'b1, a, $urandom(), 4'($urandom()));
      apb(1'b0, a, '0, '0);
    end
    read_all();

    // Restart pulse
    $display("tb_apb_regs: restart pulse");
    m_restarts = 0;
    apb(1'b1, 12'h004, 32'h1, 4'h1);
    apb(1'b1, 12'h004, 32'h0, 4'hF);
    apb(1'b1, 12'h004, 32'h1, 4'h2);
    apb(1'b1, 12'h004, 32'hFFFF_FFFF, 4'hF);
    repeat (2) @(posedge clk);
    check(m_restarts == 2, $sformatf("restart pulses %0d, expected 2", m_restarts));

    // Unmapped and unaligned addresses
    $display("tb_apb_regs: unmapped addresses");
    foreach (all_regs[i]) begin
      apb(1'b1, all_regs[i] | 12'h1, $urandom(), 4'hF);
      apb(1'b0, all_regs[i] | 12'h2, '0, '0);
    end
    for (int i = 0; i < 100; i++) begin
      a = 12'($urandom());
      apb(1'($urandom()), a, $urandom(), 4'hF);
    end
    foreach (a_list_unmapped[i]) begin
      apb(1'b1, a_list_unmapped[i], 32'hFFFF_FFFF, 4'hF);
      apb(1'b0, a_list_unmapped[i], '0, '0);
    end
    read_all();

    // Each interrupt source alone, enabled and masked
    $display("tb_apb_regs: interrupt sources");
    apb(1'b1, 12'h010, 32'h1FF, 4'hF);
    for (int i = 0; i < NUM_IRQ; i++) begin
      apb(1'b1, 12'h014, 32'(1 << i), 4'hF);
      @(posedge clk);
      if (i == 8) begin
        st_up <= 1'b0;
        @(posedge clk);
        st_up <= 1'b1;
      end else begin
        ev[i] <= 1'b1;
        @(posedge clk);
        ev[i] <= 1'b0;
      end
      repeat (2) @(negedge clk);
      check(irq == 1'b1, $sformatf("irq not raised by source %0d", i));
      apb(1'b0, 12'h010, '0, '0);
      apb(1'b1, 12'h014, 32'h0, 4'hF);
      @(negedge clk);
      check(irq == 1'b0, $sformatf("irq not masked for source %0d", i));
      apb(1'b1, 12'h014, 32'h1FF, 4'hF);
      apb(1'b1, 12'h010, 32'(1 << i), (i == 8) ? 4'h1 : 4'h2);
      apb(1'b1, 12'h010, 32'(1 << i), (i == 8) ? 4'h2 : 4'h1);
      @(negedge clk);
      check(irq == 1'b0, $sformatf("irq not cleared for source %0d", i));
      apb(1'b1, 12'h014, 32'h0, 4'hF);
    end
    st_up <= 1'b0;

    // Counters count, saturate and clear
    $display("tb_apb_regs: counters");
    for (int i = 0; i < NUM_CNT; i++) begin
      apb(1'b1, 12'h100 + 12'(4 * i), 32'h0, 4'h0);
      repeat (5) begin
        @(posedge clk);
        ev[i] <= 1'b1;
        @(posedge clk);
        ev[i] <= 1'b0;
      end
      apb(1'b0, 12'h100 + 12'(4 * i), '0, '0);
      check(m_cnt[i] == 5, $sformatf("counter %0d model at %0d", i, m_cnt[i]));
      @(negedge clk);
      dut.rg_cnt_q[i] = 32'hFFFF_FFFD;
      m_cnt[i] = 32'hFFFF_FFFD;
      repeat (4) begin
        @(posedge clk);
        ev[i] <= 1'b1;
      end
      @(posedge clk);
      ev[i] <= 1'b0;
      apb(1'b0, 12'h100 + 12'(4 * i), '0, '0);
      check(m_cnt[i] == 32'hFFFF_FFFF, $sformatf("counter %0d did not saturate", i));
      apb(1'b1, 12'h100 + 12'(4 * i), $urandom(), 4'($urandom()));
      apb(1'b0, 12'h100 + 12'(4 * i), '0, '0);
    end

    // Everything at once
    $display("tb_apb_regs: random traffic with events");
    events_on = 1'b1;
    for (int n = 0; n < 3000; n++) begin
      a = all_regs[$urandom_range(all_regs.size()-1)];
      if ($urandom_range(9) == 0) a = 12'($urandom());
      if (n % 500 == 0) apb_back_to_back(a);
      else apb(1'($urandom()), a, $urandom(), 4'($urandom()));
      if (n == 1500) begin
        $display("tb_apb_regs: reset under traffic");
        do_reset(3);
        apb(1'b0, 12'h014, '0, '0);
        read_all();
      end
    end
    events_on = 1'b0;
    @(posedge clk);
    ev <= '0;
    repeat (4) @(posedge clk);
    read_all();

    $display("tb_apb_regs: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  end

endmodule
