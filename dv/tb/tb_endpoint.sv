// Endpoint top-level testbench

`include "dv/tb/tbl_tb_test.svh"

module tb_endpoint;

  import tbl_tb_ref::*;

  localparam int HALF_PERIOD = 1111;
  localparam int PROGRESS_EVERY = 5000;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_LINK_STATUS = 12'h008;
  localparam bit [11:0] REG_DIE_ID = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam bit [11:0] REG_CNT_CRC = 12'h100;
  localparam bit [31:0] ID_VALUE = 32'h5442_4C01;
  localparam bit [11:0] REG_CREDIT_CFG = 12'h070;
  localparam bit [11:0] REG_SYNC_INTERVAL = 12'h074;
  localparam bit [11:0] REG_PORT_WEIGHT = 12'h028;
  localparam int IRQ_CRC = 0;
  localparam int IRQ_LINK_FAIL = 6;
  localparam int IRQ_PEER_RESET = 7;
  localparam int IRQ_LINK_UP = 8;
  localparam int LOSSY_TARGET = 85;
  localparam bit [11:0] REG_LINK_CTRL = 12'h004;
  localparam bit [11:0] REG_REPLAY_TIMEOUT = 12'h078;
  localparam bit [11:0] REG_RETRY_LIMIT = 12'h07C;
  localparam int IRQ_REPLAY = 2;
  localparam int IRQ_TIMEOUT = 3;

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
  wire core_tx_valid[NUM_INST];
  wire chan_tx_ready[NUM_INST];

  // PCS backpressure on each sender, which holds its beats out of the channel
  bit pcs_hold[NUM_INST] = '{default: 1'b0};
  wire irq[NUM_INST];

  string test_name = "uc1_random";
  int latency = 200;
  bit configured = 1'b0;
  int tests_started = 0;
  longint watchdog = 0;
  int txns = 0;
  int share_window = 100000;
  int reset_errors = 0;

  // Payload slots by cause, as the slot monitor counts them
  typedef struct packed {
    longint flits;
    longint msg;
    longint no_msg;
    longint credit;
    longint replay_full;
    longint replayed;
    longint control;
    longint held_back;
  } slot_count_t;

  // Measurement window
  bit window_open = 1'b0;
  longint window_start = 0;
  longint window_cycles = 0;
  slot_count_t window_first[NUM_INST];
  slot_count_t window_slots[NUM_INST];

  // Freed slots waiting for their credit at the peer's sender, per receiver and (VC, pool)
  typedef struct {
    longint count;
    longint cycle;
  } freed_mark_t;
  bit credit_watch = 1'b0;
  freed_mark_t freed_marks[NUM_INST][16][$];
  longint freed_seen[NUM_INST][16];
  longint credit_delay_max[NUM_INST];
  longint credit_matches[NUM_INST];

  always #HALF_PERIOD clk = ~clk;

  // Count cycles on the falling edge so every model sees one value per rising edge
  always @(negedge clk) cycle++;

  for (genvar i = 0; i < NUM_INST; i++) begin : g_inst
    wire [   3:0] s_axi_awvalid;
    wire [   3:0] s_axi_awready;
    wire [  23:0] s_axi_awid;
    wire [ 191:0] s_axi_awaddr;
    wire [  31:0] s_axi_awlen;
    wire [  11:0] s_axi_awsize;
    wire [   7:0] s_axi_awburst;
    wire [  15:0] s_axi_awqos;
    wire [  31:0] s_axi_awuser;
    wire [   3:0] s_axi_wvalid;
    wire [   3:0] s_axi_wready;
    wire [2047:0] s_axi_wdata;
    wire [ 255:0] s_axi_wstrb;
    wire [   3:0] s_axi_wlast;
    wire [   3:0] s_axi_bvalid;
    wire [   3:0] s_axi_bready;
    wire [  23:0] s_axi_bid;
    wire [   7:0] s_axi_bresp;
    wire [   3:0] s_axi_arvalid;
    wire [   3:0] s_axi_arready;
    wire [  23:0] s_axi_arid;
    wire [ 191:0] s_axi_araddr;
    wire [  31:0] s_axi_arlen;
    wire [  11:0] s_axi_arsize;
    wire [   7:0] s_axi_arburst;
    wire [  15:0] s_axi_arqos;
    wire [  31:0] s_axi_aruser;
    wire [   3:0] s_axi_rvalid;
    wire [   3:0] s_axi_rready;
    wire [  23:0] s_axi_rid;
    wire [2047:0] s_axi_rdata;
    wire [   7:0] s_axi_rresp;
    wire [   3:0] s_axi_rlast;

    wire          m_axi_awvalid;
    wire          m_axi_awready;
    wire [   3:0] m_axi_awid;
    wire [  47:0] m_axi_awaddr;
    wire [   7:0] m_axi_awlen;
    wire [   2:0] m_axi_awsize;
    wire [   1:0] m_axi_awburst;
    wire          m_axi_wvalid;
    wire          m_axi_wready;
    wire [1023:0] m_axi_wdata;
    wire [ 127:0] m_axi_wstrb;
    wire          m_axi_wlast;
    wire          m_axi_bvalid;
    wire          m_axi_bready;
    wire [   3:0] m_axi_bid;
    wire [   1:0] m_axi_bresp;
    wire          m_axi_arvalid;
    wire          m_axi_arready;
    wire [   3:0] m_axi_arid;
    wire [  47:0] m_axi_araddr;
    wire [   7:0] m_axi_arlen;
    wire [   2:0] m_axi_arsize;
    wire [   1:0] m_axi_arburst;
    wire          m_axi_rvalid;
    wire          m_axi_rready;
    wire [   3:0] m_axi_rid;
    wire [1023:0] m_axi_rdata;
    wire [   1:0] m_axi_rresp;
    wire          m_axi_rlast;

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

    tbl_endpoint u_ep (
        .clk(clk),
        .rst_n(rst_n[i]),
        .s_axi_awvalid(s_axi_awvalid),
        .s_axi_awready(s_axi_awready),
        .s_axi_awid(s_axi_awid),
        .s_axi_awaddr(s_axi_awaddr),
        .s_axi_awlen(s_axi_awlen),
        .s_axi_awsize(s_axi_awsize),
        .s_axi_awburst(s_axi_awburst),
        .s_axi_awqos(s_axi_awqos),
        .s_axi_awuser(s_axi_awuser),
        .s_axi_wvalid(s_axi_wvalid),
        .s_axi_wready(s_axi_wready),
        .s_axi_wdata(s_axi_wdata),
        .s_axi_wstrb(s_axi_wstrb),
        .s_axi_wlast(s_axi_wlast),
        .s_axi_bvalid(s_axi_bvalid),
        .s_axi_bready(s_axi_bready),
        .s_axi_bid(s_axi_bid),
        .s_axi_bresp(s_axi_bresp),
        .s_axi_arvalid(s_axi_arvalid),
        .s_axi_arready(s_axi_arready),
        .s_axi_arid(s_axi_arid),
        .s_axi_araddr(s_axi_araddr),
        .s_axi_arlen(s_axi_arlen),
        .s_axi_arsize(s_axi_arsize),
        .s_axi_arburst(s_axi_arburst),
        .s_axi_arqos(s_axi_arqos),
        .s_axi_aruser(s_axi_aruser),
        .s_axi_rvalid(s_axi_rvalid),
        .s_axi_rready(s_axi_rready),
        .s_axi_rid(s_axi_rid),
        .s_axi_rdata(s_axi_rdata),
        .s_axi_rresp(s_axi_rresp),
        .s_axi_rlast(s_axi_rlast),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_awid(m_axi_awid),
        .m_axi_awaddr(m_axi_awaddr),
        .m_axi_awlen(m_axi_awlen),
        .m_axi_awsize(m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_wvalid(m_axi_wvalid),
        .m_axi_wready(m_axi_wready),
        .m_axi_wdata(m_axi_wdata),
        .m_axi_wstrb(m_axi_wstrb),
        .m_axi_wlast(m_axi_wlast),
        .m_axi_bvalid(m_axi_bvalid),
        .m_axi_bready(m_axi_bready),
        .m_axi_bid(m_axi_bid),
        .m_axi_bresp(m_axi_bresp),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_arid(m_axi_arid),
        .m_axi_araddr(m_axi_araddr),
        .m_axi_arlen(m_axi_arlen),
        .m_axi_arsize(m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rready(m_axi_rready),
        .m_axi_rid(m_axi_rid),
        .m_axi_rdata(m_axi_rdata),
        .m_axi_rresp(m_axi_rresp),
        .m_axi_rlast(m_axi_rlast),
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
        .pcs_tx_valid(core_tx_valid[i]),
        .pcs_tx_ready(tx_ready[i]),
        .pcs_tx_sof(tx_sof[i]),
        .pcs_tx_data(tx_data[i]),
        .pcs_rx_valid(rx_valid[1-i]),
        .pcs_rx_sof(rx_sof[1-i]),
        .pcs_rx_data(rx_data[1-i])
    );

    for (genvar p = 0; p < NUM_PORT; p++) begin : g_port
      tbl_tb_axi_master #(
          .INST(i),
          .PORT(p)
      ) u_master (
          .clk(clk),
          .rst_n(rst_n[i]),
          .awvalid(s_axi_awvalid[p]),
          .awready(s_axi_awready[p]),
          .awid(s_axi_awid[6*p+:6]),
          .awaddr(s_axi_awaddr[48*p+:48]),
          .awlen(s_axi_awlen[8*p+:8]),
          .awsize(s_axi_awsize[3*p+:3]),
          .awburst(s_axi_awburst[2*p+:2]),
          .awqos(s_axi_awqos[4*p+:4]),
          .awuser(s_axi_awuser[8*p+:8]),
          .wvalid(s_axi_wvalid[p]),
          .wready(s_axi_wready[p]),
          .wdata(s_axi_wdata[512*p+:512]),
          .wstrb(s_axi_wstrb[64*p+:64]),
          .wlast(s_axi_wlast[p]),
          .bvalid(s_axi_bvalid[p]),
          .bready(s_axi_bready[p]),
          .bid(s_axi_bid[6*p+:6]),
          .bresp(s_axi_bresp[2*p+:2]),
          .arvalid(s_axi_arvalid[p]),
          .arready(s_axi_arready[p]),
          .arid(s_axi_arid[6*p+:6]),
          .araddr(s_axi_araddr[48*p+:48]),
          .arlen(s_axi_arlen[8*p+:8]),
          .arsize(s_axi_arsize[3*p+:3]),
          .arburst(s_axi_arburst[2*p+:2]),
          .arqos(s_axi_arqos[4*p+:4]),
          .aruser(s_axi_aruser[8*p+:8]),
          .rvalid(s_axi_rvalid[p]),
          .rready(s_axi_rready[p]),
          .rid(s_axi_rid[6*p+:6]),
          .rdata(s_axi_rdata[512*p+:512]),
          .rresp(s_axi_rresp[2*p+:2]),
          .rlast(s_axi_rlast[p])
      );
    end

    tbl_tb_hbm #(
        .INST(i)
    ) u_hbm (
        .clk(clk),
        .rst_n(rst_n[i]),
        .awvalid(m_axi_awvalid),
        .awready(m_axi_awready),
        .awid(m_axi_awid),
        .awaddr(m_axi_awaddr),
        .awlen(m_axi_awlen),
        .awsize(m_axi_awsize),
        .awburst(m_axi_awburst),
        .wvalid(m_axi_wvalid),
        .wready(m_axi_wready),
        .wdata(m_axi_wdata),
        .wstrb(m_axi_wstrb),
        .wlast(m_axi_wlast),
        .bvalid(m_axi_bvalid),
        .bready(m_axi_bready),
        .bid(m_axi_bid),
        .bresp(m_axi_bresp),
        .arvalid(m_axi_arvalid),
        .arready(m_axi_arready),
        .arid(m_axi_arid),
        .araddr(m_axi_araddr),
        .arlen(m_axi_arlen),
        .arsize(m_axi_arsize),
        .arburst(m_axi_arburst),
        .rvalid(m_axi_rvalid),
        .rready(m_axi_rready),
        .rid(m_axi_rid),
        .rdata(m_axi_rdata),
        .rresp(m_axi_rresp),
        .rlast(m_axi_rlast)
    );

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

    // Gate both sides of the handshake, so that the channel takes no beat the link still holds
    assign tx_valid[i] = core_tx_valid[i] && !pcs_hold[i];
    assign tx_ready[i] = chan_tx_ready[i] && !pcs_hold[i];

    tbl_tb_channel #(
        .DIR(i),
        .WEIGHT_FIELD(1'b1)
    ) u_channel (
        .clk(clk),
        .tx_rst_n(rst_n[i]),
        .tx_valid(tx_valid[i]),
        .tx_ready(chan_tx_ready[i]),
        .tx_sof(tx_sof[i]),
        .tx_data(tx_data[i]),
        .rx_valid(rx_valid[i]),
        .rx_sof(rx_sof[i]),
        .rx_data(rx_data[i])
    );

    // Check that no port accepts or offers a transfer while in reset
    always @(posedge clk) begin
      if (rst_n[i] === 1'b0) begin
        if (s_axi_awready !== 4'h0 || s_axi_wready !== 4'h0 || s_axi_arready !== 4'h0 ||
            s_axi_bvalid !== 4'h0 || s_axi_rvalid !== 4'h0 || m_axi_awvalid !== 1'b0 ||
            m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0 || m_axi_bready !== 1'b0 ||
            m_axi_rready !== 1'b0 || pready !== 1'b0 || tx_valid[i] !== 1'b0) begin
          reset_errors++;
          fail($sformatf(
               {
                 "instance %0d in reset: awready %b wready %b arready %b bvalid %b ",
                 "rvalid %b, HBM awvalid %b wvalid %b arvalid %b bready %b rready %b, ",
                 "pready %b, PCS valid %b"
               },
               i,
               s_axi_awready,
               s_axi_wready,
               s_axi_arready,
               s_axi_bvalid,
               s_axi_rvalid,
               m_axi_awvalid,
               m_axi_wvalid,
               m_axi_arvalid,
               m_axi_bready,
               m_axi_rready,
               pready,
               tx_valid[i]
               ));
        end
      end
    end

    // Return the recorded port weights to their reset value
    always @(posedge clk) if (rst_n[i] === 1'b0) reset_port_weight(i);

    // Copy the slot monitor's counters of this instance every cycle
    slot_count_t slots_now;
    longint freed_now[8][2];
    longint returned_now[8][2];
    always @(negedge clk) begin
      slots_now.flits = longint'(u_ep.u_link.u_slot_mon.flits);
      slots_now.msg = longint'(u_ep.u_link.u_slot_mon.slots_msg);
      slots_now.no_msg = longint'(u_ep.u_link.u_slot_mon.slots_no_msg);
      slots_now.credit = longint'(u_ep.u_link.u_slot_mon.slots_credit);
      slots_now.replay_full = longint'(u_ep.u_link.u_slot_mon.slots_replay_full);
      slots_now.replayed = longint'(u_ep.u_link.u_slot_mon.slots_replayed);
      slots_now.control = longint'(u_ep.u_link.u_slot_mon.slots_control);
      slots_now.held_back = longint'(u_ep.u_link.u_slot_mon.slots_no_msg_pending);
      for (int v = 0; v < 8; v++) begin
        for (int p = 0; p < 2; p++) begin
          freed_now[v][p]    = longint'(u_ep.u_link.u_slot_mon.freed[v][p]);
          returned_now[v][p] = longint'(u_ep.u_link.u_slot_mon.returned[v][p]);
        end
      end
    end
  end

  `include "dv/tb/tbl_tb_link_tests.svh"

  // Register access by instance number
  task automatic apb_read(int inst, bit [11:0] addr, output bit [31:0] data);
    if (inst == 0) g_inst[0].u_apb.read(addr, data);
    else g_inst[1].u_apb.read(addr, data);
  endtask

  task automatic apb_write(int inst, bit [11:0] addr, bit [31:0] data);
    if (inst == 0) g_inst[0].u_apb.write(addr, data);
    else g_inst[1].u_apb.write(addr, data);
    if (addr == REG_PORT_WEIGHT) note_port_weight(inst, data);
  endtask

  function automatic longint apb_done_cycle(int inst);
    return (inst == 0) ? g_inst[0].u_apb.last_done_cycle : g_inst[1].u_apb.last_done_cycle;
  endfunction

  function automatic int apb_waits(int inst);
    return (inst == 0) ? g_inst[0].u_apb.last_waits : g_inst[1].u_apb.last_waits;
  endfunction

  function automatic string pct(longint num, longint den);
    if (den == 0) return "n/a (nothing measured)";
    return $sformatf("%0.2f%%", 100.0 * real'(num) / real'(den));
  endfunction

  function automatic void figure(string name, longint num, longint den, real target);
    string verdict;
    if (den == 0) verdict = "MISS (nothing measured)";
    else if (100.0 * real'(num) / real'(den) >= target) verdict = "met";
    else verdict = "MISS";
    $display("FIGURE %s: %s (%0d / %0d), target >= %0.0f%%: %s", name, pct(num, den), num, den,
             target, verdict);
  endfunction

  function automatic void report_link(int dir, string label, bit with_target);
    longint slots;
    slots = 15 * cstat[dir].flits;
    if (cstat[dir].flits == 0)
      fail($sformatf("%s: no flits measured on direction %0d", label, dir));
    $display("FIGURE %s: direction %0d->%0d flits %0d (data %0d, idle %0d, credit %0d, sync %0d)",
             label, dir, 1 - dir, cstat[dir].flits, cstat[dir].data_flits, cstat[dir].idle_flits,
             cstat[dir].credit_flits, cstat[dir].sync_flits);
    if (with_target)
      figure($sformatf("%s flit capacity used %0d->%0d", label, dir, 1 - dir), cstat[dir].msg_slots,
             slots, 90.0);
    else
      $display(
          "FIGURE %s flit capacity used %0d->%0d: %s (no target in this test)",
          label,
          dir,
          1 - dir,
          pct(
              cstat[dir].msg_slots, slots
          )
      );
    report_slots(label, dir);
  endfunction

  function automatic void clear_measure();
    for (int d = 0; d < NUM_INST; d++) begin
      cstat[d].flits = 0;
      cstat[d].data_flits = 0;
      cstat[d].idle_flits = 0;
      cstat[d].credit_flits = 0;
      cstat[d].sync_flits = 0;
      cstat[d].init_flits = 0;
      cstat[d].msg_slots = 0;
      cstat[d].three_write_flits = 0;
      cstat[d].whole_writes = 0;
      cstat[d].new_slots = 0;
    end
  endfunction

  function automatic void report_transactions();
    int rd = 0, wr = 0, fx = 0;
    for (int m = 0; m < NUM_MASTER; m++) begin
      rd += rd_done[m];
      wr += wr_done[m];
      fx += fixed_done[m];
    end
    $display("FIGURE transactions completed: %0d reads, %0d writes, %0d FIXED", rd, wr, fx);
    for (int i = 0; i < NUM_INST; i++) begin
      longint aw = 0, w = 0, ar = 0;
      for (int p = 0; p < NUM_PORT; p++) begin
        aw += mstat[i*NUM_PORT+p].aw_stall;
        w += mstat[i*NUM_PORT+p].w_stall;
        ar += mstat[i*NUM_PORT+p].ar_stall;
      end
      $display("FIGURE instance %0d ports: cycles with valid and no ready: AW %0d, W %0d, AR %0d",
               i, aw, w, ar);
    end
    for (int i = 0; i < NUM_INST; i++)
    $display(
        "FIGURE HBM %0d: %0d write bursts (%0d B), %0d read bursts (%0d B), peak %0d outstanding",
        i,
        hstat[i].wr_bursts,
        hstat[i].wr_bytes,
        hstat[i].rd_bursts,
        hstat[i].rd_bytes,
        hstat[i].max_active
    );
  endfunction

  // Print the cover counts, and fail on an event the test must reach
  function automatic void report_cover(bit required);
    longint opcode[4], strobe1 = 0, strobe2 = 0, continued = 0, flit_type[8];
    string names[8] = '{"idle", "data", "credit", "sync", "init", "type 5", "type 6", "type 7"};
    for (int k = 0; k < 8; k++) flit_type[k] = 0;
    for (int k = 0; k < 4; k++) opcode[k] = 0;
    for (int d = 0; d < NUM_INST; d++) begin
      for (int k = 0; k < 4; k++) opcode[k] += flit_cover[d].opcode[k];
      for (int k = 0; k < 8; k++) flit_type[k] += flit_cover[d].flit_type[k];
      strobe1 += flit_cover[d].strobe1;
      strobe2 += flit_cover[d].strobe2;
      continued += flit_cover[d].continued;
    end
    $display(
        "COVER requests: %0d WRAP, %0d narrow, %0d partial write beats, %0d FIXED, %0d class changes of an ID",
        req_cover.wrap, req_cover.narrow, req_cover.partial, req_cover.fixed,
        req_cover.class_change);
    $display(
        "COVER headers: %0d read requests, %0d write requests, %0d read responses, %0d write responses",
        opcode[0], opcode[1], opcode[2], opcode[3]);
    $display(
        "COVER headers: %0d with one strobe slot, %0d with two, %0d continued into the next flit",
        strobe1, strobe2, continued);
    $display("COVER flits: %0d idle, %0d data, %0d credit, %0d sync, %0d init", flit_type[0],
             flit_type[1], flit_type[2], flit_type[3], flit_type[4]);
    $display("COVER read request weight fields: %0d and %0d checked, %0d and %0d wrong",
             cstat[0].weights_checked, cstat[1].weights_checked, cstat[0].weight_errors,
             cstat[1].weight_errors);
    if (!required) return;
    if (req_cover.wrap == 0 || req_cover.narrow == 0 || req_cover.partial == 0 ||
        req_cover.class_change == 0)
      fail("cover: a WRAP, narrow, partial or class-changing request was never made");
    for (int k = 0; k < 4; k++)
    if (opcode[k] == 0) fail($sformatf("cover: no header with opcode %0d was sent", k));
    if (strobe1 == 0 || strobe2 == 0) fail("cover: no partial write with one or two strobe slots");
    if (continued == 0) fail("cover: no message continued into the next flit");
    foreach (names[k])
    if ((k == 0 || k == 1 || k == 3 || k == 4) && flit_type[k] == 0)
      fail($sformatf("cover: no %s flit was sent", names[k]));
  endfunction

  function automatic void progress();
    int rd = 0, wr = 0, gen = 0, tgt = 0;
    for (int m = 0; m < NUM_MASTER; m++) begin
      rd += rd_done[m];
      wr += wr_done[m] + fixed_done[m];
      gen += mstat[m].generated;
      tgt += mcfg[m].target;
    end
    $display(
        "[cycle %0d] %s: issued %0d of %0d, done %0d reads %0d writes, %0d outstanding, %0d errors",
        cycle, test_name, gen, tgt, rd, wr, total_outstanding(), errors);
  endfunction

  task automatic finish(string reason);
    for (int d = 0; d < NUM_INST; d++)
      if (cstat[d].weight_errors > 0)
        fail($sformatf(
             "channel %0d: %0d headers with a wrong weight field (of %0d read requests checked)",
             d,
             cstat[d].weight_errors,
             cstat[d].weights_checked
             ));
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
      for (int m = 0; m < NUM_MASTER; m++)
      if (outstanding[m] > 0 || mstat[m].generated < mcfg[m].target)
        $display(
            "watchdog: master %0d (instance %0d port %0d) issued %0d of %0d, %0d outstanding",
            m,
            m / NUM_PORT,
            m % NUM_PORT,
            mstat[m].generated,
            mcfg[m].target,
            outstanding[m]
        );
      for (int m = 0; m < NUM_MASTER; m++)
      $display(
          "watchdog: master %0d accepted %0d AW, %0d W, %0d AR; %0d requests queued",
          m,
          mstat[m].aw_sent,
          mstat[m].w_sent,
          mstat[m].ar_sent,
          mstat[m].queued
      );
      for (int d = 0; d < NUM_INST; d++)
      $display(
          "watchdog: channel %0d->%0d carried %0d flits, %0d data",
          d,
          1 - d,
          cstat[d].all_flits,
          cstat[d].all_data_flits
      );
      report_transactions();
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

  // Check the ID, program the die numbers and wait for the link
  task automatic bring_up();
    bit [31:0] value;
    bit up[NUM_INST];
    for (int i = 0; i < NUM_INST; i++) begin
      apb_read(i, REG_ID, value);
      if (value != ID_VALUE) fail($sformatf("instance %0d: ID reads %h", i, value));
      apb_write(i, REG_DIE_ID, 32'(die_id[i]));
      apb_write(i, REG_IRQ_ENABLE, 32'h1FF);
    end
    $display("[cycle %0d] waiting for link up", cycle);
    up[0] = 1'b0;
    up[1] = 1'b0;
    while (!(up[0] && up[1])) begin
      for (int i = 0; i < NUM_INST; i++) begin
        apb_read(i, REG_LINK_STATUS, value);
        up[i] = value[0];
      end
      wait_cycles(32);
    end
    $display("[cycle %0d] link up on both instances", cycle);
    credit_check_after = cycle + longint'(ccfg[0].latency + ccfg[1].latency) + 200;
  endtask

  // Run the configured requesters and measure while they issue
  task automatic run_phase(string label, bit [NUM_MASTER-1:0] active);
    bit issuing, busy;
    $display("[cycle %0d] phase %s starts", cycle, label);
    open_window();
    for (int m = 0; m < NUM_MASTER; m++) if (active[m]) mcfg[m].go = 1'b1;
    issuing = 1'b1;
    busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      if (issuing) begin
        issuing = 1'b0;
        for (int m = 0; m < NUM_MASTER; m++)
        if (active[m] && (mstat[m].generated < mcfg[m].target || mstat[m].queued > 0))
          issuing = 1'b1;
        if (!issuing) begin
          close_window();
          $display("[cycle %0d] phase %s: every request issued", cycle, label);
        end
      end
      busy = issuing || total_outstanding() > 0;
    end
    for (int m = 0; m < NUM_MASTER; m++) mcfg[m].go = 1'b0;
    $display("[cycle %0d] phase %s: every response received", cycle, label);
  endtask

  // Checks after the traffic has drained
  task automatic final_checks(bit lossless);
    bit [31:0] value;
    wait_cycles(300);
    for (int i = 0; i < NUM_INST; i++)
      if (hstat[i].pending != 0 || hstat[i].active != 0)
        fail($sformatf(
             "HBM %0d: %0d requests or beats left, %0d transactions open",
             i,
             hstat[i].pending,
             hstat[i].active
             ));
    if (total_outstanding() != 0) fail("transactions outstanding at the end");
    void'(g_inst[0].u_hbm.compare_memory());
    void'(g_inst[1].u_hbm.compare_memory());
    for (int i = 0; i < NUM_INST; i++) begin
      apb_read(i, REG_LINK_STATUS, value);
      if (value[2:0] != 3'b001)
        fail($sformatf("instance %0d: LINK_STATUS %h at the end", i, value));
      if (lossless) begin
        for (int c = 0; c < 6; c++) begin
          apb_read(i, REG_CNT_CRC + 12'(4 * c), value);
          if (value != 0)
            fail($sformatf(
                 "instance %0d: error counter at %h reads %0d on a lossless link",
                 i,
                 REG_CNT_CRC + 12'(4 * c),
                 value
                 ));
        end
        apb_read(i, REG_IRQ_STATUS, value);
        if (value[7:0] != 0 || !value[IRQ_LINK_UP])
          fail($sformatf("instance %0d: IRQ_STATUS %h, expected only LINK_UP", i, value));
      end
    end
    for (int d = 0; d < NUM_INST; d++)
      $display(
          "FIGURE channel %0d->%0d: %0d flits sent in all, %0d data",
          d,
          1 - d,
          cstat[d].all_flits,
          cstat[d].all_data_flits
      );
  endtask

  function automatic void set_all(int mode, int target);
    for (int m = 0; m < NUM_MASTER; m++) begin
      mcfg[m].mode   = mode;
      mcfg[m].target = target;
    end
  endfunction

  // Random reads and writes on every port of both instances
  task automatic test_random(int latency, int per_port, string label);
    for (int d = 0; d < NUM_INST; d++) ccfg[d].latency = latency;
    reset_both(20);
    bring_up();
    set_all(MODE_RANDOM, per_port);
    run_phase(label, '1);
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b1);
    report_link(0, label, 1'b1);
    report_link(1, label, 1'b1);
  endtask

  // Replay buffer sizing runs at L = 400 whatever the row gives
  task automatic test_replay_sizing(int per_port);
    if (latency != 400) $display("review_replay_sizing runs at latency 400");
    test_random(400, per_port, "replay sizing L=400");
  endtask

  // Stream 64 B full writes from one instance, or read them back on every port
  task automatic test_stream(int per_port, bit merge_figures);
    longint share_num[NUM_INST], share_den[NUM_INST], writes[NUM_INST];
    longint cap_num[NUM_INST], cap_den[NUM_INST];
    int bursts_before;
    for (int i = 0; i < NUM_INST; i++) begin
      hcfg[i].ready_pct = 100;
      hcfg[i].rgap_pct  = 0;
    end
    reset_both(20);
    bring_up();
    for (int i = 0; i < NUM_INST; i++) begin
      if (merge_figures && i == 1) break;
      for (int m = 0; m < NUM_MASTER; m++) begin
        mcfg[m].mode = MODE_STREAM_WR;
        mcfg[m].stream_start = 0;
        mcfg[m].target = per_port;
        mcfg[m].bready_pct = 100;
        mcfg[m].partial_pct = 0;
      end
      bursts_before = hstat[1-i].wr_bursts;
      run_phase($sformatf("stream writes from instance %0d", i),
                NUM_MASTER'(4'hF) << (NUM_PORT * i));
      share_num[i] = cstat[i].three_write_flits;
      share_den[i] = cstat[i].data_flits;
      writes[i] = cstat[i].whole_writes;
      cap_num[i] = cstat[i].msg_slots;
      cap_den[i] = 15 * cstat[i].flits;
      report_link(i, $sformatf("stream writes %0d->%0d", i, 1 - i), 1'b0);
      $display(
          "FIGURE HBM %0d: %0d write bursts for %0d 64 B writes (%0.2f writes per burst)", 1 - i,
          hstat[1-i].wr_bursts - bursts_before, NUM_PORT * per_port,
          real'(NUM_PORT * per_port) / real'((hstat[1-i].wr_bursts - bursts_before) > 0 ? (hstat[1-i].wr_bursts - bursts_before) : 1));
    end

    // Read every streamed line back
    for (int m = 0; m < NUM_MASTER; m++) begin
      mcfg[m].mode = MODE_STREAM_RD;
      mcfg[m].stream_start = 0;
      mcfg[m].target = mstat[m].generated + per_port;
      mcfg[m].rready_pct = 100;
    end
    bursts_before = hstat[1].rd_bursts + hstat[0].rd_bursts;
    run_phase("stream reads", merge_figures ? NUM_MASTER'(4'hF) : '1);
    report_link(0, "stream reads", 1'b0);
    report_link(1, "stream reads", 1'b0);
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b0);
    for (int i = 0; i < NUM_INST; i++) begin
      if (merge_figures && i == 1) break;
      figure($sformatf("flits with three whole 64 B writes %0d->%0d", i, 1 - i), share_num[i],
             share_den[i], 95.0);
      figure($sformatf("stream writes flit capacity used %0d->%0d", i, 1 - i), cap_num[i],
             cap_den[i], 90.0);
    end
    if (merge_figures) begin
      figure("stream reads flit capacity used 1->0 (read responses)", cstat[1].msg_slots,
             15 * cstat[1].flits, 90.0);
      $display("FIGURE HBM 1: %0d read bursts for %0d 64 B reads, %0d bursts crossed a boundary",
               hstat[1].rd_bursts, NUM_PORT * per_port, hstat[1].boundary_errors);
    end
  endtask

  // FIXED bursts mixed into random traffic
  task automatic test_fixed(int per_port);
    reset_both(20);
    bring_up();
    set_all(MODE_RANDOM, per_port);
    for (int m = 0; m < NUM_MASTER; m++) mcfg[m].fixed_pct = 15;
    run_phase("fixed bursts", '1);
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b0);
    report_link(0, "fixed bursts", 1'b0);
    report_link(1, "fixed bursts", 1'b0);
  endtask

  // One ID per port whose class changes with every request
  task automatic test_same_id(int per_port);
    reset_both(20);
    bring_up();
    set_all(MODE_SAME_ID, per_port);
    for (int m = 0; m < NUM_MASTER; m++) mcfg[m].fixed_pct = 0;
    run_phase("same ID, changing class", '1);
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b0);
    report_link(0, "same ID", 1'b0);
    report_link(1, "same ID", 1'b0);
  endtask

  // A write, a read and a register read in the first cycle after reset, twice
  task automatic test_reset_first_cycle(int per_port);
    longint release_cycle;
    bit [31:0] id_value[NUM_INST];
    for (int round = 0; round < 2; round++) begin
      $display("[cycle %0d] reset round %0d", cycle, round);

      // Assert reset between clock edges so that no edge sees it half applied
      @(negedge clk);
      #1;
      rst_n[0] = 1'b0;
      rst_n[1] = 1'b0;
      wait_cycles(4);
      for (int m = 0; m < NUM_MASTER; m++) begin
        mcfg[m].mode = MODE_RANDOM;
        mcfg[m].write_pct = 100;
        mcfg[m].narrow_pct = 0;
        mcfg[m].target = mstat[m].generated + 1;
        mcfg[m].go = 1'b1;
        mstat[m].aw_first_cycle = -1;
        mstat[m].w_first_cycle = -1;
        mstat[m].ar_first_cycle = -1;
      end
      wait_cycles(2);
      for (int m = 0; m < NUM_MASTER; m++) begin
        mcfg[m].write_pct = 0;
        mcfg[m].target = mstat[m].generated + 1;
      end
      wait_cycles(8);
      for (int m = 0; m < NUM_MASTER; m++)
      if (mstat[m].queued == 0) fail($sformatf("master %0d: nothing queued before reset ends", m));
      @(negedge clk);
      #1;
      release_cycle = cycle;
      rst_n[0] = 1'b1;
      rst_n[1] = 1'b1;
      fork
        g_inst[0].u_apb.read(REG_ID, id_value[0]);
        g_inst[1].u_apb.read(REG_ID, id_value[1]);
      join
      wait_cycles(4);
      for (int i = 0; i < NUM_INST; i++) begin
        if (id_value[i] != ID_VALUE)
          fail($sformatf(
               "instance %0d: ID read in the first cycle after reset gave %h", i, id_value[i]));
        if (apb_done_cycle(i) != release_cycle + 2 || apb_waits(i) != 0)
          fail($sformatf(
               "instance %0d: APB read from the first cycle after reset ended at cycle %0d with %0d wait states, expected cycle %0d",
               i,
               apb_done_cycle(
                   i
               ),
               apb_waits(
                   i
               ),
               release_cycle + 2
               ));
      end
      for (int m = 0; m < NUM_MASTER; m++) begin
        if (mstat[m].aw_first_cycle != release_cycle + 1 ||
            mstat[m].w_first_cycle != release_cycle + 1 ||
            mstat[m].ar_first_cycle != release_cycle + 1)
          fail($sformatf(
               "master %0d: first AW, W, AR accepted at cycles %0d, %0d, %0d, expected %0d",
               m,
               mstat[m].aw_first_cycle,
               mstat[m].w_first_cycle,
               mstat[m].ar_first_cycle,
               release_cycle + 1
               ));
      end
      bring_up();
      for (int m = 0; m < NUM_MASTER; m++) begin
        mcfg[m].write_pct = 50;
        mcfg[m].narrow_pct = 20;
        mcfg[m].target = mstat[m].generated + per_port;
      end
      run_phase($sformatf("traffic after reset round %0d", round), '1);
    end
    final_checks(1'b1);
    report_transactions();
    $display("FIGURE reset checks: %0d ready or valid outputs seen high in reset", reset_errors);
  endtask

  // Program both instances
  task automatic write_both(bit [11:0] addr, bit [31:0] data);
    apb_write(0, addr, data);
    apb_write(1, addr, data);
  endtask

  function automatic void set_loss(int corrupt_one_in, int drop_one_in);
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].corrupt_one_in = corrupt_one_in;
      ccfg[d].drop_one_in = drop_one_in;
      ccfg[d].drop_burst = 8;
    end
  endfunction

  // Start a burst of 8 dropped flits on one direction after a delay
  task automatic drop_later(int dir, int after);
    fork
      begin
        wait_cycles(after);
        $display("[cycle %0d] dropping a burst of %0d flits on %0d->%0d", cycle,
                 ccfg[dir].drop_burst, dir, 1 - dir);
        ccfg[dir].drop_now = 1'b1;
      end
    join_none
  endtask

  // Set while a call of corrupt_next owns the corruption settings of the channels
  bit corrupt_busy = 1'b0;

  // Corrupt the next flits of the given types on both directions
  task automatic corrupt_next(bit [7:0] types, int count, int limit);
    fork
      begin
        longint deadline;

        // Wait for an earlier call to end, because its clean-up clears the shared settings
        while (corrupt_busy) @(negedge clk);
        corrupt_busy = 1'b1;
        deadline = cycle + longint'(limit);
        $display("[cycle %0d] corrupting the next %0d flits of types %b in each direction", cycle,
                 count, types);
        for (int d = 0; d < NUM_INST; d++) begin
          ccfg[d].corrupt_types = types;
          ccfg[d].corrupt_run   = count;
        end
        while ((ccfg[0].corrupt_run > 0 || ccfg[1].corrupt_run > 0) && cycle < deadline)
        @(negedge clk);
        if (ccfg[0].corrupt_run > 0 || ccfg[1].corrupt_run > 0)
          $display(
              "[cycle %0d] no flit of types %b came within %0d cycles on %0d of the directions",
              cycle,
              types,
              limit,
              (ccfg[0].corrupt_run > 0) + (ccfg[1].corrupt_run > 0)
          );
        for (int d = 0; d < NUM_INST; d++) begin
          ccfg[d].corrupt_types = 8'hFF;
          ccfg[d].corrupt_run   = 0;
        end
        corrupt_busy = 1'b0;
      end
    join_none
  endtask

  task automatic read_counters(int inst, output bit [31:0] count[6]);
    for (int c = 0; c < 6; c++) apb_read(inst, REG_CNT_CRC + 12'(4 * c), count[c]);
  endtask

  // Stop the faults, let the last bad flit arrive, then check the error counters
  task automatic lossy_checks(string label, int corrupted_after_up[NUM_INST]);
    bit [31:0] count  [NUM_INST][6];
    bit [31:0] status;
    longint crc_sum = 0, replay_sum = 0;
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].corrupt_one_in = 0;
      ccfg[d].drop_one_in = 0;
      ccfg[d].corrupt_run = 0;
      ccfg[d].wrap_drops = 0;
      ccfg[d].drop_now = 1'b0;
      ccfg[d].corrupt_next_of = 8'h00;
    end
    wait_cycles(ccfg[0].latency + ccfg[1].latency + 100);
    for (int i = 0; i < NUM_INST; i++) begin
      read_counters(i, count[i]);
      $display(
          "FIGURE %s instance %0d counters: CRC %0d, SEQ %0d, REPLAY %0d, TIMEOUT %0d, SYNC %0d, PROTOCOL %0d",
          label, i, count[i][0], count[i][1], count[i][2], count[i][3], count[i][4], count[i][5]);
      $display(
          "FIGURE %s channel %0d->%0d: %0d flits corrupted (idle %0d, data %0d, credit %0d, sync %0d, init %0d), %0d dropped, %0d data flits lost",
          label, 1 - i, i, cstat[1-i].corrupted, cstat[1-i].corrupted_type[0],
          cstat[1-i].corrupted_type[1], cstat[1-i].corrupted_type[2], cstat[1-i].corrupted_type[3],
          cstat[1-i].corrupted_type[4], cstat[1-i].dropped, cstat[1-i].lost_data);
      crc_sum += count[i][0];
      replay_sum += count[i][2];

      // Every corrupted flit is one bad CRC, except that a side may skip those it ignores while initializing
      if (count[i][0] > 32'(cstat[1-i].corrupted) || count[i][0] < 32'(corrupted_after_up[1-i]))
        fail($sformatf(
             "instance %0d: CNT_CRC %0d, but the channel corrupted %0d flits toward it (%0d after link up)",
             i,
             count[i][0],
             cstat[1-i].corrupted,
             corrupted_after_up[1-i]
             ));
      if (cstat[i].lost_data > 0 && count[i][2] == 0)
        fail($sformatf(
             "instance %0d: %0d of its data flits were lost and CNT_REPLAY is 0",
             i,
             cstat[i].lost_data
             ));
      if (count[i][4] != 0)
        fail($sformatf("instance %0d: CNT_SYNC %0d, a sync value was rejected", i, count[i][4]));
      if (count[i][5] != 0)
        fail($sformatf("instance %0d: CNT_PROTOCOL %0d under loss", i, count[i][5]));
      apb_read(i, REG_IRQ_STATUS, status);
      if (status[IRQ_LINK_FAIL] || status[IRQ_PEER_RESET])
        fail($sformatf("instance %0d: IRQ_STATUS %h shows a link failure or a peer reset", i, status
             ));
      if (status[IRQ_CRC] != (count[i][0] != 0))
        fail($sformatf(
             "instance %0d: IRQ_STATUS %h disagrees with CNT_CRC %0d", i, status, count[i][0]));
    end
    if (crc_sum == 0 || replay_sum == 0)
      fail($sformatf("%s: no CRC error or no replay was seen (%0d, %0d)", label, crc_sum, replay_sum
           ));
  endtask

  // New message slots per slot of flit capacity, beside the lossy target and the go-back-N ceiling
  function automatic void report_goodput(string label);
    real loss_rate, measured_rate, round_trip;
    for (int d = 0; d < NUM_INST; d++) begin
      report_slots(label, d);
      loss_rate = ((ccfg[d].corrupt_one_in > 0) ? 1.0 / real'(ccfg[d].corrupt_one_in) : 0.0) +
          ((ccfg[d].drop_one_in > 0) ? 1.0 / real'(ccfg[d].drop_one_in) : 0.0);
      measured_rate = (cstat[d].all_flits > 0) ?
          real'(cstat[d].replays) / real'(cstat[d].all_flits) : 0.0;
      round_trip = real'(ccfg[0].latency + ccfg[1].latency) / 2.0;
      $display(
          "FIGURE %s go-back-N ceiling %0d->%0d: 1/(1 + p x RT) = 1/(1 + %0.5f x %0.0f) = %0.2f%%, with p the channel's loss events per flit and RT the round trip of %0d cycles in flits; %0.2f%% from the %0d replays seen in %0d flits; measured %s, target >= %0d%%",
          label, d, 1 - d, loss_rate, round_trip, 100.0 / (1.0 + loss_rate * round_trip),
          ccfg[0].latency + ccfg[1].latency, 100.0 / (1.0 + measured_rate * round_trip),
          cstat[d].replays, cstat[d].all_flits, pct(cstat[d].new_slots, 15 * cstat[d].flits),
          LOSSY_TARGET);
    end
    for (int d = 0; d < NUM_INST; d++) begin
      $display(
          "FIGURE %s throughput %0d->%0d: %s of flit payload carried new messages (%0d / %0d slots; %s with replays), target >= %0d%%: %s",
          label, d, 1 - d, pct(cstat[d].new_slots, 15 * cstat[d].flits), cstat[d].new_slots,
          15 * cstat[d].flits, pct(cstat[d].msg_slots, 15 * cstat[d].flits), LOSSY_TARGET,
          (label != "uc2_lossy") ? "reported only" :
          (cstat[d].flits > 0 && 100 * cstat[d].new_slots >= LOSSY_TARGET * 15 * cstat[d].flits) ?
          "met" : "MISS");
      $display(
          "FIGURE %s replays %0d->%0d: %0d replays, %0d flits resent, %0d sequence wraps, %0d credit counter wraps, %0d syncs checked, %0d credit flits in or right after a replay",
          label, d, 1 - d, cstat[d].replays, cstat[d].replayed_flits, cstat[d].seq_wraps,
          cstat[d].credit_wraps, cstat[d].syncs_checked, cstat[d].credit_near_replay);
    end
  endfunction

  // Replays that started while a credit flit was due
  int replay_credit_aimed = 0;

  function automatic bit lossy_wrap_reached();
    for (int d = 0; d < NUM_INST; d++)
    if (cstat[d].seq_wraps == 0 || cstat[d].credit_wraps == 0 || cstat[d].wrap_bursts == 0)
      return 1'b0;
    return 1'b1;
  endfunction

  // Corrupt the next idle, data and sync flit on both directions if no flit of that type has
  // been corrupted yet. With the traffic stopped, idle flits follow at once and syncs within
  // SYNC_INTERVAL flits.
  task automatic lossy_corrupt_missing();
    bit [31:0] interval;
    longint deadline;
    bit [7:0] missing;
    apb_read(0, REG_SYNC_INTERVAL, interval);
    deadline = cycle + 4 * longint'(interval[15:0]) + 2000;
    while (corrupt_busy) @(negedge clk);
    for (int k = 0; k < 4; k++)
      missing[k] = k != 2 && cstat[0].corrupted_type[k] + cstat[1].corrupted_type[k] == 0;
    missing[7:4] = 4'h0;
    if (missing == 8'h00) return;
    $display("[cycle %0d] corrupting the next flit of types %b in each direction", cycle, missing);
    for (int d = 0; d < NUM_INST; d++) ccfg[d].corrupt_next_of = missing;
    while ((ccfg[0].corrupt_next_of & ccfg[1].corrupt_next_of & missing) != 0 && cycle < deadline)
      @(negedge clk);
    for (int d = 0; d < NUM_INST; d++) ccfg[d].corrupt_next_of = 8'h00;
  endtask

  // Random traffic over a channel that corrupts and drops flits
  task automatic test_lossy(string mode, int per_port);
    int after_up[NUM_INST];
    int latency;
    latency = ccfg[0].latency;
    set_loss(1000, 20000);

    // Corrupt init flits during the bring-up, three in a row for the sync test
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].corrupt_types = 8'h10;
      ccfg[d].corrupt_run   = (mode == "sync_corrupt") ? 3 : 1;
    end
    reset_both(20);
    bring_up();
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].corrupt_types = 8'hFF;
      ccfg[d].corrupt_run = 0;
      after_up[d] = cstat[d].corrupted;
    end
    set_all(MODE_RANDOM, per_port);
    link_check_start();

    // Run the directed cases until their corner thread has reached the corner, and corrupt a
    // data flit in each direction while the traffic is heavy
    if (mode != "random") begin
      for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = LINK_ENDLESS;
      for (int d = 0; d < NUM_INST; d++) ccfg[d].corrupt_next_of[1] = 1'b1;
    end

    case (mode)
      "sync_corrupt": begin
        write_both(REG_SYNC_INTERVAL, 32'd64);
        fork
          begin
            for (int k = 0; k < 8; k++) begin
              wait_cycles(2500);
              $display("[cycle %0d] corrupting the next 3 sync flits in each direction", cycle);
              for (int d = 0; d < NUM_INST; d++) begin
                ccfg[d].corrupt_types = 8'h08;
                ccfg[d].corrupt_run   = 3;
              end
              wait (ccfg[0].corrupt_run == 0 && ccfg[1].corrupt_run == 0);
              for (int d = 0; d < NUM_INST; d++) ccfg[d].corrupt_types = 8'hFF;
            end
            link_stop_traffic(per_port);
          end
        join_none
      end
      "wrap": begin
        for (int m = 0; m < NUM_MASTER; m++) mcfg[m].force_class = 0;
        for (int d = 0; d < NUM_INST; d++) ccfg[d].wrap_drops = 6;

        // The channel drops a burst as a sequence number or credit counter wraps
        fork
          begin
            while (!lossy_wrap_reached()) wait_cycles(64);
            $display("[cycle %0d] both counters wrapped with a loss burst in each direction",
                     cycle);
            link_stop_traffic(per_port);
          end
        join_none
      end
      "replay_credit": begin
        set_loss(1000, 0);

        // Send 64 B writes from instance 0 and 64 B reads from instance 1, so that instance 0
        // frees one-slot read requests and write responses on many (VC, pool) pairs while the
        // direction 0->1 carries the data, and instance 1 frees the writes
        for (int m = 0; m < NUM_MASTER; m++) begin
          iso_requester(m, (m < NUM_PORT) ? 100 : 0, 64, -1);
          mcfg[m].target = LINK_ENDLESS;
        end
        write_both(REG_CREDIT_CFG, 32'h0001_0001);
        fork
          begin
            int hits[NUM_INST] = '{default: 0};
            bit hit;
            for (int k = 0; k < 12 && (hits[0] == 0 || hits[1] == 0); k++) begin
              wait_cycles(1500);
              $display("[cycle %0d] holding HBM %0d to build up freed slots", cycle, k % 2);
              hcfg[k%2].ready_pct = 0;
              wait_cycles(1000);
              aim_replay_credit(k % 2, hit);
              hcfg[k%2].ready_pct = 90;
              if (hit) begin
                hits[k%2]++;
                replay_credit_aimed++;

                // The credit flit is due, so the next one from this side is corrupted
                if (cstat[k%2].corrupted_type[2] == 0) ccfg[k%2].corrupt_next_of[2] = 1'b1;
              end
            end
            link_stop_traffic(per_port);
          end
        join_none
      end
      default: begin
        drop_later(0, 3000);
        drop_later(1, 5000);
        drop_later(0, 12000);
        drop_later(1, 14000);
      end
    endcase

    // Arm the corruption of the next idle, data and sync flit in each direction that has not
    // had one corrupted yet. Idle flits are rare at saturation, so a 1-in-1,000 draw alone can
    // miss them.
    if (mode == "random")
      fork
        begin
          wait_cycles(4000);
          if (ccfg[0].corrupt_one_in > 0)
            for (int d = 0; d < NUM_INST; d++) begin
              for (int k = 0; k < 4; k++)
              if (k != 2 && cstat[d].corrupted_type[k] == 0) ccfg[d].corrupt_next_of[k] = 1'b1;
              $display("[cycle %0d] corrupting the next flit of types %b on %0d->%0d", cycle,
                       ccfg[d].corrupt_next_of, d, 1 - d);
            end
        end
      join_none

    // Corrupt one sync and one credit flit in each direction
    if (mode == "random") begin
      fork
        begin
          wait_cycles(7000);
          corrupt_next(8'h08, 1, 3000);
          wait_cycles(3000);
          corrupt_next(8'h04, 1, 6000);
        end
      join_none
    end

    run_phase(test_name, '1);
    if (mode != "random") lossy_corrupt_missing();
    report_goodput(test_name);
    lossy_checks(test_name, after_up);
    final_checks(1'b0);
    link_quiet_check(test_name);
    link_report(test_name);
    link_sync_totals(test_name, 1'b1);
    report_transactions();
    report_cover(mode == "random");

    // Require the corner each test is named for
    for (int k = 0; k < 5; k++)
      if (k != 2 && cstat[0].corrupted_type[k] + cstat[1].corrupted_type[k] == 0)
        fail($sformatf("no flit of type %0d was corrupted: corner not reached", k));
    case (mode)
      "sync_corrupt":
      if (cstat[0].sync_run_max < 3 || cstat[1].sync_run_max < 3 ||
          cstat[0].corrupted_type[3] < 6 || cstat[1].corrupted_type[3] < 6 ||
          cstat[0].syncs_checked == 0 || cstat[1].syncs_checked == 0)
        fail($sformatf(
             "sync flits corrupted %0d and %0d (at most %0d and %0d in a row), syncs checked %0d and %0d: corner not reached",
             cstat[0].corrupted_type[3],
             cstat[1].corrupted_type[3],
             cstat[0].sync_run_max,
             cstat[1].sync_run_max,
             cstat[0].syncs_checked,
             cstat[1].syncs_checked
             ));
      "wrap":
      for (int d = 0; d < NUM_INST; d++)
        if (cstat[d].seq_wraps == 0 || cstat[d].credit_wraps == 0 || cstat[d].wrap_bursts == 0)
          fail($sformatf(
               "direction %0d->%0d: %0d sequence wraps, %0d credit counter wraps, %0d loss bursts at a wrap: corner not reached",
               d,
               1 - d,
               cstat[d].seq_wraps,
               cstat[d].credit_wraps,
               cstat[d].wrap_bursts
               ));
      "replay_credit": begin
        $display("FIGURE %s: %0d replays started with a credit flit due", test_name,
                 replay_credit_aimed);
        if (replay_credit_aimed == 0)
          fail("no replay started while a credit flit was due: corner not reached");
        if (cstat[0].credit_near_replay + cstat[1].credit_near_replay == 0)
          fail("no credit flit was sent during or right after a replay: corner not reached");
        if (cstat[0].corrupted_type[2] + cstat[1].corrupted_type[2] == 0)
          fail("no credit flit was corrupted: corner not reached");
      end
      default: ;
    endcase
  endtask

  // Releases of each instance's reset by cycle parity
  int release_parity[NUM_INST][2] = '{default: 0};

  // Flush the queued requests of one requester model
  function automatic void flush_master(int m);
    case (m)
      0: g_inst[0].g_port[0].u_master.flush();
      1: g_inst[0].g_port[1].u_master.flush();
      2: g_inst[0].g_port[2].u_master.flush();
      3: g_inst[0].g_port[3].u_master.flush();
      4: g_inst[1].g_port[0].u_master.flush();
      5: g_inst[1].g_port[1].u_master.flush();
      6: g_inst[1].g_port[2].u_master.flush();
      default: g_inst[1].g_port[3].u_master.flush();
    endcase
  endfunction

  // Assert one instance's reset and drop the requests of its requesters
  task automatic assert_reset(int inst);
    int lost = 0;
    @(negedge clk);
    #1;
    rst_n[inst] = 1'b0;
    for (int p = 0; p < NUM_PORT; p++) begin
      mcfg[inst*NUM_PORT+p].go = 1'b0;
      lost += abandon(inst * NUM_PORT + p);
      flush_master(inst * NUM_PORT + p);
    end
    $display("[cycle %0d] reset of instance %0d asserted, %0d of its requests dropped with it",
             cycle, inst, lost);
  endtask

  // Release a reset on a cycle of the given parity and resume the requesters
  task automatic release_reset(int inst, int parity);
    @(negedge clk);
    #1;
    if (parity >= 0 && (cycle % 2) != longint'(parity)) begin
      @(negedge clk);
      #1;
    end
    rst_n[inst] = 1'b1;
    for (int p = 0; p < NUM_PORT; p++) mcfg[inst*NUM_PORT+p].go = 1'b1;
    release_parity[inst][cycle%2]++;
    $display("[cycle %0d] reset of instance %0d released on an %s cycle", cycle, inst,
             (cycle % 2 == 0) ? "even" : "odd");
  endtask

  // Restore the registers a reset cleared
  task automatic reconfigure(int inst);
    apb_write(inst, REG_DIE_ID, 32'(die_id[inst]));
    apb_write(inst, REG_IRQ_ENABLE, 32'h1FF);
  endtask

  task automatic wait_up();
    bit [31:0] value;
    bit up[NUM_INST];
    longint deadline;
    deadline = cycle + 4 * longint'(ccfg[0].latency + ccfg[1].latency) + 6000;
    up[0] = 1'b0;
    up[1] = 1'b0;
    while (!(up[0] && up[1]) && cycle < deadline) begin
      wait_cycles(32);
      for (int i = 0; i < NUM_INST; i++) begin
        apb_read(i, REG_LINK_STATUS, value);
        up[i] = value[0];
      end
    end
    if (!(up[0] && up[1])) fail($sformatf("link not up again on both sides by cycle %0d", cycle));
    else $display("[cycle %0d] link up again on both instances", cycle);
    credit_check_after = cycle + longint'(ccfg[0].latency + ccfg[1].latency) + 200;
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

  // Reset one instance under traffic
  task automatic reset_one(int victim, int hold, bit mid_flit, int parity);
    int survivor, marked = 0;
    longint deadline;
    bit [31:0] value;
    survivor = 1 - victim;
    apb_write(survivor, REG_IRQ_STATUS, 32'h1FF);
    apb_write(survivor, REG_IRQ_ENABLE, 32'h1 << IRQ_PEER_RESET);
    credit_check_after = 64'h7FFF_FFFF_FFFF_FFFF;

    // Wait for a beat 0 to be taken, so the reset falls before its beat 1
    if (mid_flit) begin
      do
      @(negedge clk);
      while (!(tx_valid[victim] === 1'b1 && tx_sof[victim] === 1'b1 && tx_ready[victim] === 1'b1));
      @(posedge clk);
      $display("[cycle %0d] instance %0d sent beat 0 of a flit", cycle, victim);
    end
    if (total_outstanding() == 0) fail("no transaction outstanding when the reset was asserted");
    if (cstat[victim].all_data_flits == 0) fail("no data flit sent before the reset");
    assert_reset(victim);
    wait_cycles(hold);
    release_reset(victim, parity);
    reconfigure(victim);

    // Let the survivor's requests taken before it saw the peer reset end either way
    deadline = cycle + 2 * longint'(ccfg[0].latency + ccfg[1].latency) + 4000;
    while (irq[survivor] !== 1'b1 && cycle < deadline) @(negedge clk);
    if (irq[survivor] !== 1'b1) fail($sformatf("instance %0d saw no peer reset", survivor));
    else $display("[cycle %0d] instance %0d raised PEER_RESET", cycle, survivor);
    for (int p = 0; p < NUM_PORT; p++) marked += allow_reset_outcome(survivor * NUM_PORT + p);
    $display("[cycle %0d] %0d requests of instance %0d were taken before it saw the peer reset",
             cycle, marked, survivor);
    wait_up();
    apb_read(survivor, REG_IRQ_STATUS, value);
    if (!value[IRQ_PEER_RESET])
      fail($sformatf("instance %0d: IRQ_STATUS %h without PEER_RESET", survivor, value));
    apb_write(survivor, REG_IRQ_ENABLE, 32'h1FF);
  endtask

  // Reset both instances, together or one after the other
  task automatic reset_pair(int first, int stagger, int hold);
    credit_check_after = 64'h7FFF_FFFF_FFFF_FFFF;
    if (total_outstanding() == 0) fail("no transaction outstanding when the reset was asserted");
    if (stagger == 0) begin
      @(negedge clk);
      #1;
      rst_n[0] = 1'b0;
      rst_n[1] = 1'b0;
      for (int m = 0; m < NUM_MASTER; m++) begin
        mcfg[m].go = 1'b0;
        void'(abandon(m));
        flush_master(m);
      end
      $display("[cycle %0d] reset of both instances asserted", cycle);
      wait_cycles(hold);
      @(negedge clk);
      #1;
      rst_n[0] = 1'b1;
      rst_n[1] = 1'b1;
      for (int m = 0; m < NUM_MASTER; m++) mcfg[m].go = 1'b1;
      $display("[cycle %0d] reset of both instances released", cycle);
    end else begin
      assert_reset(first);
      wait_cycles(stagger);
      assert_reset(1 - first);
      wait_cycles(hold - stagger);
      release_reset(first, -1);
      wait_cycles(stagger);
      release_reset(1 - first, -1);
    end
    reconfigure(0);
    reconfigure(1);
    wait_up();
  endtask

  // Check the error counters after resets
  task automatic reset_checks(string label);
    bit [31:0] count[6];
    for (int i = 0; i < NUM_INST; i++) begin
      read_counters(i, count);
      $display(
          "FIGURE %s instance %0d counters: CRC %0d, SEQ %0d, REPLAY %0d, TIMEOUT %0d, SYNC %0d, PROTOCOL %0d",
          label, i, count[0], count[1], count[2], count[3], count[4], count[5]);
      if (count[0] != 0 || count[4] != 0 || count[5] != 0)
        fail($sformatf(
             "instance %0d: CNT_CRC %0d, CNT_SYNC %0d, CNT_PROTOCOL %0d after resets on a clean channel",
             i,
             count[0],
             count[4],
             count[5]
             ));
    end
    $display(
        "FIGURE %s: %0d requests dropped with a reset port, %0d caught by a peer reset ended OKAY, %0d SLVERR",
        label, abandoned, reset_okay, reset_slverr);
  endtask

  // Reset scenarios under random traffic, then new traffic on the new session
  task automatic test_reset(string mode, int per_port);
    int latency;
    latency = ccfg[0].latency;
    reset_both(20);
    bring_up();
    link_check_start();

    // Keep every requester busy until the reset sequence is over
    set_all(MODE_RANDOM, 1 << 24);
    fork
      run_phase({test_name, " with resets"}, '1);
      begin
        wait_cycles(3000);
        case (mode)
          "one_side": begin
            reset_one(1, 40, 1'b0, -1);
            check_stays_up(2 * latency + 1500);
          end
          "both": begin
            for (int d = 0; d < NUM_INST; d++) lstat[d].init_ack_at_up = 0;
            reset_pair(0, 0, 40);
            check_stays_up(2 * latency + 1500);
            wait_cycles(2000);
            reset_pair(0, 100, 150);
            check_stays_up(2 * latency + 1500);
            wait_cycles(2000);
            reset_pair(1, 100, 150);
            check_stays_up(2 * latency + 1500);
          end
          default: begin
            for (int round = 0; round < 4; round++) begin
              reset_one(round / 2, 10 + round, 1'b1, round % 2);
              check_stays_up(2 * latency + 1500);
              wait_cycles(1500);
            end
          end
        endcase
        $display("[cycle %0d] reset sequence done", cycle);
        for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = mstat[m].generated + per_port;
      end
    join
    final_checks(1'b0);
    reset_checks(test_name);

    // New traffic on the new session must complete cleanly
    for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = mstat[m].generated + per_port / 3;
    run_phase("traffic after the resets", '1);
    final_checks(1'b0);
    reset_checks(test_name);
    link_quiet_check(test_name);
    link_report(test_name);

    // Require the corner each test is named for
    case (mode)
      "one_side":
      case_needs(
          "link-up flits of the survivor's old session received by instance 1 after its release",
          lstat[0].old_linkup_after_release);
      "both":
      case_needs("init flits with init-ack set received by a side already up",
                 lstat[0].init_ack_at_up + lstat[1].init_ack_at_up);
      default: begin
        for (int i = 0; i < NUM_INST; i++) begin
          $display(
              "FIGURE %s: instance %0d cut %0d flits between their beats, released on %0d even and %0d odd cycles",
              test_name, i, cstat[i].cut_flits, release_parity[i][0], release_parity[i][1]);
          if (cstat[i].cut_flits < 2 || release_parity[i][0] == 0 || release_parity[i][1] == 0)
            fail($sformatf(
                 "instance %0d: %0d flits cut by a reset, %0d and %0d releases on even and odd cycles: corner not reached",
                 i,
                 cstat[i].cut_flits,
                 release_parity[i][0],
                 release_parity[i][1]
                 ));
        end
      end
    endcase
    report_transactions();
    report_link(0, test_name, 1'b0);
    report_link(1, test_name, 1'b0);
  endtask

  // Slot monitor counters of one instance
  function automatic slot_count_t slot_counts(int inst);
    return (inst == 0) ? g_inst[0].slots_now : g_inst[1].slots_now;
  endfunction

  function automatic slot_count_t slot_delta(slot_count_t last, slot_count_t first);
    slot_count_t d;
    d.flits = last.flits - first.flits;
    d.msg = last.msg - first.msg;
    d.no_msg = last.no_msg - first.no_msg;
    d.credit = last.credit - first.credit;
    d.replay_full = last.replay_full - first.replay_full;
    d.replayed = last.replayed - first.replayed;
    d.control = last.control - first.control;
    d.held_back = last.held_back - first.held_back;
    return d;
  endfunction

  // Start counting flits and slots afresh
  function automatic void open_window();
    clear_measure();
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].measure = 1'b1;
      window_first[d] = slot_counts(d);
    end
    window_start = cycle;
    window_open  = 1'b1;
  endfunction

  function automatic void close_window();
    if (!window_open) return;
    for (int d = 0; d < NUM_INST; d++) begin
      ccfg[d].measure = 1'b0;
      window_slots[d] = slot_delta(slot_counts(d), window_first[d]);
    end
    window_cycles = cycle - window_start;
    window_open   = 1'b0;
    $display("[cycle %0d] measurement window closed: %0d cycles from cycle %0d", cycle,
             window_cycles, window_start);
  endfunction

  function automatic bit target_reached(bit [NUM_MASTER-1:0] active);
    for (int m = 0; m < NUM_MASTER; m++)
    if (active[m] && mstat[m].generated >= mcfg[m].target) return 1'b1;
    return 1'b0;
  endfunction

  // Run a phase, measuring from the end of its ramp-up until the first requester has issued all
  task automatic run_window(string label, bit [NUM_MASTER-1:0] active, int warmup);
    fork
      run_phase(label, active);
      begin
        wait_cycles(warmup);
        if (target_reached(active) || !window_open) begin
          fail($sformatf("%s: a requester ran out within the ramp-up of %0d cycles", label, warmup
               ));
        end else begin
          open_window();
          $display("[cycle %0d] measurement window opened after a ramp-up of %0d cycles", cycle,
                   warmup);
          while (!target_reached(active)) @(posedge clk);
          close_window();
        end
      end
    join
  endtask

  // Print where the payload slots of one direction went in the last window
  function automatic void report_slots(string label, int dir);
    slot_count_t c;
    longint total, sum;
    c = window_slots[dir];
    total = 15 * c.flits;
    sum = c.msg + c.no_msg + c.credit + c.replay_full + c.replayed + c.control;
    if (c.flits <= 0 || sum != total)
      fail($sformatf(
           "%s: slot monitor %0d->%0d counted %0d flits and %0d slots in the window, expected 15 per flit",
           label,
           dir,
           1 - dir,
           c.flits,
           sum
           ));

    // Cross-check the monitor against the channel, allowing a flit at each end of the window
    if (c.flits - cstat[dir].flits > 2 || cstat[dir].flits - c.flits > 2 ||
        c.msg - cstat[dir].new_slots > 30 || cstat[dir].new_slots - c.msg > 30)
      fail($sformatf(
           "%s: slot monitor %0d->%0d counted %0d flits and %0d message slots, the channel %0d and %0d",
           label,
           dir,
           1 - dir,
           c.flits,
           c.msg,
           cstat[dir].flits,
           cstat[dir].new_slots
           ));
    $display("FIGURE %s slots %0d->%0d over a window of %0d cycles: %0d flits, %0d payload slots",
             label, dir, 1 - dir, window_cycles, c.flits, total);
    $display(
        "FIGURE %s slots %0d->%0d: messages %0d (%s), no message ready %0d (%s), credits exhausted %0d (%s)",
        label, dir, 1 - dir, c.msg, pct(c.msg, total), c.no_msg, pct(c.no_msg, total), c.credit,
        pct(c.credit, total));
    $display(
        "FIGURE %s slots %0d->%0d: replay window full %0d (%s), replayed flits %0d (%s), control flits %0d (%s)",
        label, dir, 1 - dir, c.replay_full, pct(c.replay_full, total), c.replayed, pct(
        c.replayed, total), c.control, pct(c.control, total));
    $display(
        "FIGURE %s slots %0d->%0d: %0d of the no-message slots were sent while a message waited behind link-down, a replay or the packer latency",
        label, dir, 1 - dir, c.held_back);
    report_peak(label, 1 - dir);
  endfunction

  // Print the largest occupancy of one receive buffer since reset
  function automatic void report_peak(string label, int inst);
    longint shared, vc_peak[8];
    int largest = 0;
    if (inst == 0) begin
      shared = longint'(g_inst[0].u_ep.u_link.u_slot_mon.peak_shared);
      for (int v = 0; v < 8; v++)
      vc_peak[v] = longint'(g_inst[0].u_ep.u_link.u_slot_mon.peak_vc[v]);
    end else begin
      shared = longint'(g_inst[1].u_ep.u_link.u_slot_mon.peak_shared);
      for (int v = 0; v < 8; v++)
      vc_peak[v] = longint'(g_inst[1].u_ep.u_link.u_slot_mon.peak_vc[v]);
    end
    for (int v = 1; v < 8; v++) if (vc_peak[v] > vc_peak[largest]) largest = v;
    $display(
        "FIGURE %s peak shared-pool occupancy of instance %0d's receive buffer since reset: %0d of 7552 slots (largest VC %0d, %0d slots)",
        label, inst, shared, largest, vc_peak[largest]);
  endfunction

  // Match freed slots at each receiver with the credits its peer's sender gets back
  always @(posedge clk) begin
    longint freed, returned, age;
    int sender;
    if (credit_watch) begin
      for (int r = 0; r < NUM_INST; r++) begin
        sender = 1 - r;
        for (int q = 0; q < 16; q++) begin
          freed = (r == 0) ? g_inst[0].freed_now[q/2][q%2] : g_inst[1].freed_now[q/2][q%2];
          returned = (sender == 0) ? g_inst[0].returned_now[q/2][q%2] :
              g_inst[1].returned_now[q/2][q%2];
          if (freed > freed_seen[r][q]) begin
            freed_marks[r][q].push_back('{count: freed, cycle: cycle});
            freed_seen[r][q] = freed;
          end
          if (returned > freed_seen[r][q])
            fail($sformatf(
                 "instance %0d has %0d slots credited on VC %0d pool %0d, instance %0d freed %0d",
                 sender,
                 returned,
                 q / 2,
                 q % 2,
                 r,
                 freed_seen[r][q]
                 ));
          while (freed_marks[r][q].size() > 0 && freed_marks[r][q][0].count <= returned) begin
            age = cycle - freed_marks[r][q][0].cycle;
            if (age > credit_delay_max[r]) credit_delay_max[r] = age;
            credit_matches[r]++;
            void'(freed_marks[r][q].pop_front());
          end
        end
      end
    end
  end

  function automatic void start_credit_watch();
    for (int r = 0; r < NUM_INST; r++) begin
      credit_delay_max[r] = 0;
      credit_matches[r]   = 0;
      for (int q = 0; q < 16; q++) begin
        freed_marks[r][q].delete();
        freed_seen[r][q] = 0;
      end
    end
    credit_watch = 1'b1;
  endfunction

  // Print the credit figures of use case 5, counting slots still uncredited at their age
  function automatic void report_credit(string label, int latency);
    longint worst, oldest;
    credit_watch = 1'b0;
    for (int r = 0; r < NUM_INST; r++) begin
      worst  = credit_delay_max[r];
      oldest = 0;
      for (int q = 0; q < 16; q++)
      if (freed_marks[r][q].size() > 0 && cycle - freed_marks[r][q][0].cycle > oldest)
        oldest = cycle - freed_marks[r][q][0].cycle;
      if (oldest > worst) worst = oldest;
      $display(
          "FIGURE %s freed slot to credit %0d->%0d: largest delay %0d cycles over %0d freed batches (%0d cycles for a slot still uncredited), target <= %0d (64 + L): %s",
          label, r, 1 - r, worst, credit_matches[r], oldest, 64 + latency,
          (credit_matches[r] == 0) ? "MISS (nothing measured)" : (worst <= 64 + latency) ? "met" : "MISS");
    end
    for (int d = 0; d < NUM_INST; d++)
    $display(
        "FIGURE %s standalone credit flits %0d->%0d: %s (%0d of %0d flits), target <= 1%%: %s",
        label,
        d,
        1 - d,
        pct(
            cstat[d].credit_flits, cstat[d].flits
        ),
        cstat[d].credit_flits,
        cstat[d].flits,
        (cstat[d].flits == 0) ? "MISS (nothing measured)" :
        (100 * cstat[d].credit_flits <= cstat[d].flits) ? "met" : "MISS"
    );
  endfunction

  // Ramp-up before a measurement window: two round trips and the HBM latency
  function automatic int warmup_cycles(int latency);
    return 4 * latency + 1000;
  endfunction

  // Random reads and writes measured in a window of steady traffic
  task automatic test_window(int latency, int per_port, string label, bit credit_figures);
    for (int d = 0; d < NUM_INST; d++) ccfg[d].latency = latency;
    reset_both(20);
    bring_up();
    if (credit_figures) start_credit_watch();
    set_all(MODE_RANDOM, per_port);
    run_window(label, '1, warmup_cycles(latency));
    final_checks(1'b1);
    report_transactions();
    report_cover(1'b1);
    report_link(0, label, 1'b1);
    report_link(1, label, 1'b1);
    if (credit_figures) report_credit(label, latency);
  endtask

  // The same random traffic without and with IDs that change class every few requests
  task automatic test_class_change(int latency, int per_port);
    longint num[2][NUM_INST], den[2][NUM_INST];
    longint busy_before;
    string names[2] = '{"fixed classes", "classes changing"};
    reset_both(20);
    bring_up();
    for (int phase = 0; phase < 2; phase++) begin
      for (int m = 0; m < NUM_MASTER; m++) begin
        mcfg[m].mode = MODE_RANDOM;
        mcfg[m].qos_change_pct = 0;
        mcfg[m].class_every = (phase == 0) ? 0 : 3;
        mcfg[m].target = mstat[m].generated + per_port;
      end
      busy_before = req_cover.class_change_busy;
      run_window($sformatf("uc1_class_change %s", names[phase]), '1, warmup_cycles(latency));
      final_checks(1'b1);
      for (int d = 0; d < NUM_INST; d++) begin
        report_link(d, $sformatf("uc1_class_change %s", names[phase]), 1'b0);
        num[phase][d] = cstat[d].msg_slots;
        den[phase][d] = 15 * cstat[d].flits;
      end
      $display(
          "FIGURE uc1_class_change %s: %0d requests made while their ID had one outstanding on another class",
          names[phase], req_cover.class_change_busy - busy_before);
      if (phase == 1 && req_cover.class_change_busy == busy_before)
        fail("no request changed class while its ID had one outstanding: corner not reached");
    end
    report_transactions();
    report_cover(1'b1);
    for (int d = 0; d < NUM_INST; d++) begin
      figure($sformatf(
             "uc1_class_change flit capacity used %0d->%0d, classes changing every 3 requests of an ID",
             d,
             1 - d
             ), num[1][d], den[1][d], 90.0);
      figure(
          $sformatf(
          "uc1_class_change flit capacity used %0d->%0d, same traffic with fixed classes", d, 1 - d
          ), num[0][d], den[0][d], 90.0);
    end
  endtask

  // Class whose read data HBM 0 holds before the cut in lossy_timeout
  localparam int TIMEOUT_HELD_CLASS = 1;

  // Count the reads of instance 1 that wait behind an earlier read of their ID on the held class
  function automatic int timeout_waiting_reads();
    int count = 0;
    for (int k = NUM_PORT * NUM_ID; k < NUM_MASTER * NUM_ID; k++) begin
      bit blocked = 1'b0;
      for (int j = 0; j < rd_pend[k].size(); j++) begin
        if (rd_pend[k][j].qos[3:2] == 2'(TIMEOUT_HELD_CLASS)) blocked = 1'b1;
        else if (blocked) count++;
      end
    end
    return count;
  endfunction

  // True once every request is sent, every read of instance 1 not behind a held one has ended,
  // instance 0 has nothing outstanding and HBM 0 holds nothing outside the held class
  function automatic bit timeout_settled();
    for (int m = 0; m < NUM_MASTER; m++) if (mstat[m].queued > 0) return 1'b0;
    for (int m = 0; m < NUM_PORT; m++) if (outstanding[m] > 0) return 1'b0;
    for (int c = 0; c < 4; c++)
    if (c != TIMEOUT_HELD_CLASS && g_inst[0].u_hbm.class_active[c] > 0) return 1'b0;
    for (int k = NUM_PORT * NUM_ID; k < NUM_MASTER * NUM_ID; k++)
    if (rd_pend[k].size() > 0 && rd_pend[k][0].qos[3:2] != 2'(TIMEOUT_HELD_CLASS)) return 1'b0;
    return 1'b1;
  endfunction

  // Wait until the traffic has settled and channel 0->1 has carried no data flit for L + 200
  // cycles, so that every response HBM 0 gave has reached instance 1
  task automatic timeout_settle(int latency);
    longint deadline, quiet_since, flits;
    deadline = cycle + 30000;
    flits = cstat[0].all_data_flits;
    quiet_since = cycle;
    while (cycle < deadline) begin
      @(negedge clk);
      if (cstat[0].all_data_flits != flits) begin
        flits = cstat[0].all_data_flits;
        quiet_since = cycle;
      end
      if (timeout_settled() && cycle - quiet_since > longint'(latency) + 200) break;
    end
    if (cycle >= deadline) fail("the traffic did not settle with one class held");
    else
      $display(
          "[cycle %0d] settled with class %0d held: no data flit on 0->1 since cycle %0d, %0d transactions outstanding",
          cycle,
          TIMEOUT_HELD_CLASS,
          quiet_since,
          total_outstanding()
      );
  endtask

  // Drop every flit of one direction until both sides declare the link failed, then restart it
  task automatic test_timeout(int per_port);
    bit [31:0] count[NUM_INST][6];
    bit [31:0] value, timeout_value, retry_value;
    bit seen[NUM_INST], flushed[NUM_INST];
    longint failed_at[NUM_INST], flush_at[NUM_INST], deadline, cut_at, worst_end = 0;
    int latency, marked, loose, held, unsent, okay_before, slverr_before, strict_total = 0;
    latency = ccfg[0].latency;
    reset_both(20);
    bring_up();
    apb_read(0, REG_REPLAY_TIMEOUT, timeout_value);
    apb_read(0, REG_RETRY_LIMIT, retry_value);
    $display("[cycle %0d] REPLAY_TIMEOUT %0d cycles, RETRY_LIMIT %0d", cycle, timeout_value,
             retry_value);

    // Take responses at once so that few wait at the ports when the link fails, and move each
    // ID of instance 1 to another class every second request
    set_all(MODE_RANDOM, 1 << 24);
    for (int m = 0; m < NUM_MASTER; m++) begin
      mcfg[m].bready_pct = 100;
      mcfg[m].rready_pct = 100;
      if (m >= NUM_PORT) mcfg[m].class_every = 2;
      mcfg[m].go = 1'b1;
    end
    wait_cycles(3000);

    // Hold the read data of one class at HBM 0, so that a read of instance 1 on it stays
    // unanswered while the later reads of its ID on other classes return and wait behind it
    g_inst[0].u_hbm.hold_read_class = 4'(1 << TIMEOUT_HELD_CLASS);
    $display("[cycle %0d] HBM 0 holds the read data of class %0d", cycle, TIMEOUT_HELD_CLASS);
    wait_cycles(1000);
    for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = mstat[m].generated;
    timeout_settle(latency);
    held = timeout_waiting_reads();
    $display(
        "FIGURE lossy_timeout: %0d reads of instance 1 answered and waiting behind an unanswered class %0d read of their ID",
        held, TIMEOUT_HELD_CLASS);
    if (held == 0) fail("no answered read waits behind a held one: corner not reached");

    // Load the link again before the cut, with instance 1 off the held class. No credit
    // reaches instance 1 after the cut, so held requests piling up at instance 0 would leave
    // later pieces unsent at the flush.
    g_inst[1].g_port[0].u_master.avoid_class = TIMEOUT_HELD_CLASS;
    g_inst[1].g_port[1].u_master.avoid_class = TIMEOUT_HELD_CLASS;
    g_inst[1].g_port[2].u_master.avoid_class = TIMEOUT_HELD_CLASS;
    g_inst[1].g_port[3].u_master.avoid_class = TIMEOUT_HELD_CLASS;
    for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = 1 << 24;
    wait_cycles(1000);
    if (total_outstanding() == 0) fail("no transaction outstanding before the channel failed");
    for (int i = 0; i < NUM_INST; i++) begin
      apb_write(i, REG_IRQ_STATUS, 32'h1FF);
      apb_write(i, REG_IRQ_ENABLE, 32'h1 << IRQ_LINK_FAIL);
    end

    // Drop 0->1 only. Side 0 then sees no ack progress because its data flits are lost, and side 1
    // none because the acks for its flits are lost, so both sides time out. Side 0 still receives
    // the responses to its earlier requests until it fails, and nothing taken from now on can be
    // answered in either direction.
    credit_check_after = 64'h7FFF_FFFF_FFFF_FFFF;
    ccfg[0].drop_all = 1'b1;
    cut_at = cycle;

    // Release the held class once its responses can no longer cross
    @(negedge clk);
    g_inst[0].u_hbm.hold_read_class = 4'h0;
    $display("[cycle %0d] channel 0->1 drops every flit, %0d transactions outstanding", cycle,
             total_outstanding());
    deadline = cycle + longint'(timeout_value) * (longint'(retry_value) + 2) + 4 * latency + 2000;
    seen = '{default: 1'b0};
    flushed = '{default: 1'b0};
    while (!(seen[0] && seen[1] && flushed[0] && flushed[1]) && cycle < deadline) begin
      @(negedge clk);

      // Keep the requesters issuing for a while, so that requests are taken after the cut
      if (cycle == cut_at + 300)
        for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = mstat[m].generated;
      for (int i = 0; i < NUM_INST; i++) begin
        if (!seen[i] && irq[i] === 1'b1) begin
          seen[i] = 1'b1;
          failed_at[i] = cycle;
          $display("[cycle %0d] instance %0d raised LINK_FAIL", cycle, i);
        end

        // Apply the flush rule from the cycle the link flushes, or from the interrupt
        if (!flushed[i] && (mon_flush(i) || seen[i])) begin
          flushed[i] = 1'b1;
          flush_at[i] = cycle;
          marked = 0;
          loose = 0;
          unsent = 0;
          for (int p = 0; p < NUM_PORT; p++) begin
            int m, strict;
            m = i * NUM_PORT + p;
            marked += mark_flush_outcome(m, flush_at[i], cut_at, strict);
            watch_flush(m, flush_at[i]);
            loose += strict - release_held(m, flush_at[i]);
            unsent += tmo_held_rd[m] + tmo_held_wr[m];
          end
          strict_total += loose;
          $display(
              "[cycle %0d] instance %0d flushes (%s) with %0d transactions outstanding, %0d of them taken after the cut must end with SLVERR, %0d not sent whole are held for the next session",
              cycle, i, seen[i] ? "seen by LINK_FAIL" : "seen by the link flush", marked, loose,
              unsent);
        end
      end
    end
    for (int i = 0; i < NUM_INST; i++)
      if (!seen[i]) fail($sformatf("instance %0d raised no LINK_FAIL by cycle %0d", i, cycle));

    // Check the status, interrupts and counters of the failure
    for (int i = 0; i < NUM_INST; i++) begin
      apb_read(i, REG_LINK_STATUS, value);
      $display("[cycle %0d] instance %0d: LINK_STATUS %h", cycle, i, value);
      if (!value[2] || value[0])
        fail($sformatf(
             "instance %0d: LINK_STATUS %h after the retry limit, expected failed", i, value));
      apb_read(i, REG_IRQ_STATUS, value);
      if (!value[IRQ_LINK_FAIL] || !value[IRQ_TIMEOUT] || !value[IRQ_REPLAY])
        fail($sformatf("instance %0d: IRQ_STATUS %h without LINK_FAIL, TIMEOUT and REPLAY", i, value
             ));
      read_counters(i, count[i]);
      $display(
          "FIGURE lossy_timeout instance %0d counters: CRC %0d, SEQ %0d, REPLAY %0d, TIMEOUT %0d, SYNC %0d, PROTOCOL %0d",
          i, count[i][0], count[i][1], count[i][2], count[i][3], count[i][4], count[i][5]);
      if (count[i][3] != retry_value)
        fail($sformatf(
             "instance %0d: CNT_TIMEOUT %0d, expected RETRY_LIMIT %0d", i, count[i][3], retry_value
             ));
      if (count[i][2] < retry_value - 1)
        fail($sformatf(
             "instance %0d: CNT_REPLAY %0d after %0d timeouts", i, count[i][2], count[i][3]));
      if (count[i][0] != 0 || count[i][4] != 0 || count[i][5] != 0)
        fail($sformatf(
             "instance %0d: CNT_CRC %0d, CNT_SYNC %0d, CNT_PROTOCOL %0d on a channel that only drops",
             i,
             count[i][0],
             count[i][4],
             count[i][5]
             ));
      for (int c = 0; c < 6; c++) apb_write(i, REG_CNT_CRC + 12'(4 * c), 32'h0);
    end

    // Every transaction outstanding at the flush must end within the bound, which the watch checks
    deadline = cycle + LINK_FLUSH_BOUND + 4000;
    do begin
      wait_cycles(16);
      loose = 0;
      for (int m = 0; m < NUM_MASTER; m++) if (tmo_watch[m]) loose++;
    end while (loose > 0 && cycle < deadline);
    for (int m = 0; m < NUM_MASTER; m++) begin
      if (tmo_watch[m]) fail($sformatf("master %0d: the flush watch never ended", m));
      if (tmo_worst[m] > worst_end) worst_end = tmo_worst[m];
    end
    $display(
        "FIGURE lossy_timeout: %0d transactions taken after the cut ended with SLVERR (of %0d), %0d taken before it ended OKAY with their data and %0d SLVERR; the last ended %0d cycles after its flush, bound %0d + R beats",
        link_slverr, strict_total, reset_okay, reset_slverr, worst_end, LINK_FLUSH_BOUND);
    if (strict_total == 0)
      fail("no transaction was taken between the cut and the flush: corner not reached");
    if (link_slverr != strict_total)
      fail($sformatf(
           "%0d transactions taken after the cut ended with SLVERR, %0d expected",
           link_slverr,
           strict_total
           ));
    if (reset_okay == 0)
      fail($sformatf(
           "no transaction answered before the flush returned OKAY after it, with %0d answered reads waiting behind a held one at the cut: corner not reached",
           held
           ));


    // Restore the channel and restart both sides in the same cycle
    ccfg[0].drop_all = 1'b0;
    wait_cycles(2 * latency);
    for (int i = 0; i < NUM_INST; i++) begin
      apb_write(i, REG_IRQ_STATUS, 32'h1FF);
      apb_write(i, REG_IRQ_ENABLE, 32'h1FF);
    end
    $display("[cycle %0d] channel restored, restarting the link on both sides", cycle);

    // The specification does not say whether a restart sends or ends the requests taken while the
    // link was down, so let them end either way and count them
    okay_before   = reset_okay;
    slverr_before = reset_slverr;
    fork
      apb_write(0, REG_LINK_CTRL, 32'h1);
      apb_write(1, REG_LINK_CTRL, 32'h1);
    join
    held = 0;
    for (int m = 0; m < NUM_MASTER; m++) held += allow_reset_outcome(m);
    wait_up();

    // New traffic must run clean on the new session
    set_all(MODE_RANDOM, 0);
    for (int m = 0; m < NUM_MASTER; m++) mcfg[m].target = mstat[m].generated + per_port;
    run_phase("traffic after the restart", '1);
    final_checks(1'b1);
    $display(
        "FIGURE lossy_timeout: %0d requests taken while the link was down, %0d ended OKAY and %0d SLVERR after the restart",
        held, reset_okay - okay_before, reset_slverr - slverr_before);
    report_transactions();
    report_link(0, "lossy_timeout after the restart", 1'b0);
    report_link(1, "lossy_timeout after the restart", 1'b0);
  endtask

  `include "dv/tb/tbl_tb_iso_tests.svh"
  `include "dv/tb/tbl_tb_bridge_tests.svh"
  `include "dv/tb/tbl_tb_ep_fault_tests.svh"
  `include "dv/tb/tbl_tb_ep_class_tests.svh"
  `include "dv/tb/tbl_tb_ep_review_tests.svh"
  `include "dv/tb/tbl_tb_corner_tests.svh"
  `include "dv/tb/tbl_tb_ep_mixed_tests.svh"

  initial begin
    int value;
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    #1;
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("latency=%d", latency));
    if (latency < 1 || latency > 500) begin
      $display("%s: FAIL (latency %0d outside 1 to 500)", test_name, latency);
      $fatal(1, "bad latency");
    end
    die_id[0] = 8'h11;
    die_id[1] = 8'h22;
    for (int m = 0; m < NUM_MASTER; m++) mcfg[m] = default_master_cfg();
    for (int i = 0; i < NUM_INST; i++) begin
      hcfg[i] = default_hbm_cfg();
      ccfg[i] = default_chan_cfg();
      ccfg[i].latency = latency;
      if ($value$plusargs("corrupt=%d", value)) ccfg[i].corrupt_one_in = value;
      if ($value$plusargs("drop=%d", value)) ccfg[i].drop_one_in = value;
    end
    crc_init();

    watchdog = 200000;
    case (test_name)
      "uc1_random": txns = 1500;
      "uc1_stream64": txns = 1500;
      "review_replay_sizing": txns = 1500;
      "review_hbm_merge": txns = 2000;
      "fixed_burst": txns = 400;
      "same_id_class_change": txns = 300;
      "reset_first_cycle": txns = 200;
      "uc2_lossy": txns = 1000;
      "lossy_sync_corrupt": txns = 800;
      "lossy_wrap": txns = 1200;
      "lossy_replay_credit": txns = 2400;
      "reset_one_side": txns = 300;
      "reset_both": txns = 300;
      "reset_midflit": txns = 300;
      "uc1_class_change": txns = 1500;
      "uc5_credit": txns = 1500;
      "lossy_timeout": txns = 300;
      "uc3_rready": watchdog = 320000;
      "uc3_hbm_stall": watchdog = 320000;
      "uc4_weights_writes": watchdog = 130000;
      "uc4_weights_reads": watchdog = 130000;
      "uc4_weights_reads_mixed": watchdog = 130000;
      "pool_empty_at_cap": watchdog = 60000;
      "pool_contention": txns = 150;
      "sync_above_half_range": txns = 150;
      "sync_while_deltas_pending": txns = 150;
      "sync_behind_credit_flit": txns = 150;
      "credit_flit_single_index": txns = 400;
      "sync_frees_in_draw_cycle": txns = 150;
      "sync_reject_forged": txns = 150;
      "reset_peer_init_in_flight": txns = 150;
      "reset_release_together": txns = 150;
      "init_ack_first_seen": txns = 150;
      "first_data_flit_lost": txns = 150;
      "reserved_pool_two_ports": txns = 60;
      default: if (!iso_setup() && !bridge_setup() && !fault_setup()) void'(class_setup());
    endcase
    void'(review_setup());
    void'(mixed_setup());
    void'($value$plusargs("txns=%d", txns));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("window=%d", share_window));
    $display("%s: seed %0d, latency %0d, %0d transactions per port, watchdog %0d cycles",
             test_name, seed_value(), latency, txns, watchdog);

    configured = 1'b1;
  end

  // Tests
  `TBL_TEST("uc1_random", test_window(latency, txns, "uc1_random", 1'b0))
  `TBL_TEST("review_replay_sizing", test_replay_sizing(txns))
  `TBL_TEST("uc1_stream64", test_stream(txns, 1'b0))
  `TBL_TEST("review_hbm_merge", test_stream(txns, 1'b1))
  `TBL_TEST("fixed_burst", test_fixed(txns))
  `TBL_TEST("same_id_class_change", test_same_id(txns))
  `TBL_TEST("reset_first_cycle", test_reset_first_cycle(txns))
  `TBL_TEST("uc2_lossy", test_lossy("random", txns))
  `TBL_TEST("lossy_sync_corrupt", test_lossy("sync_corrupt", txns))
  `TBL_TEST("lossy_wrap", test_lossy("wrap", txns))
  `TBL_TEST("lossy_replay_credit", test_lossy("replay_credit", txns))
  `TBL_TEST("reset_one_side", test_reset("one_side", txns))
  `TBL_TEST("reset_both", test_reset("both", txns))
  `TBL_TEST("reset_midflit", test_reset("midflit", txns))
  `TBL_TEST("uc1_class_change", test_class_change(latency, txns))
  `TBL_TEST("uc5_credit", test_window(latency, txns, "uc5_credit", 1'b1))
  `TBL_TEST("lossy_timeout", test_timeout(txns))
  `TBL_TEST("uc3_rready", test_iso_rready(60000))
  `TBL_TEST("uc3_hbm_stall", test_iso_hbm_stall(60000))
  `TBL_TEST("uc4_weights_writes", test_iso_weights(1'b1, share_window, 32'h0402_0101))
  `TBL_TEST("uc4_weights_reads", test_iso_weights(1'b0, share_window, 32'h0402_0101))
  `TBL_TEST("uc4_weights_reads_mixed", test_iso_weights(1'b0, share_window, 32'h0101_0204))
  `TBL_TEST("pool_empty_at_cap", test_iso_pool_empty(10000))
  `TBL_TEST("pool_contention", test_iso_pool_contention(txns, 8000))
  `TBL_TEST("sync_above_half_range", test_sync_above_half(txns))
  `TBL_TEST("sync_while_deltas_pending", test_sync_credit(32'h00FF_00FF, 16, txns))
  `TBL_TEST("sync_behind_credit_flit", test_sync_credit(32'h0001_0001, 4, txns))
  `TBL_TEST("credit_flit_single_index", test_sync_credit(32'h0001_0001, 512, txns, 600, 1'b1))
  `TBL_TEST("sync_frees_in_draw_cycle", test_sync_credit(32'h0020_0010, 4, txns))
  `TBL_TEST("sync_reject_forged", test_sync_reject(txns))
  `TBL_TEST("reset_peer_init_in_flight", test_reset_init_in_flight(txns))
  `TBL_TEST("reset_release_together", test_reset_together(txns))
  `TBL_TEST("init_ack_first_seen", test_init_ack_first(txns))
  `TBL_TEST("first_data_flit_lost", test_first_data_lost(txns))
  `TBL_TEST("reserved_pool_two_ports", test_reserved_two_ports(txns))
  `TBL_TEST("class_stall_staging", test_iso_class_stall(10000))
  `TBL_TEST("merge_lone_write", test_merge_lone_write())
  `TBL_TEST("merge_four_ports", test_merge_four_ports(txns))
  `TBL_TEST("merge_peer_reset", test_merge_peer_reset(txns))
  `TBL_TEST("class_stall_isolation", test_class_stall_isolation(60000))
  `TBL_TEST("read_stream_64", test_read_stream(64, 64, bridge_ports(), txns))
  `TBL_TEST("read_stream_128", test_read_stream(128, 128, bridge_ports(), txns))
  `TBL_TEST("read_stream_256", test_read_stream(256, 256, bridge_ports(), txns))
  `TBL_TEST("write_four_ports_alternate", test_write_alternate(txns))
  `TBL_TEST("read_unmerged_one_port", test_read_stream(64, 256, bridge_ports(), txns))
  `TBL_TEST("read_wait_bound", test_read_wait_bound())
  `TBL_TEST("weight_zero_port", test_fault_weights(32'h0101_0100, 32'h0101_0101, 128, 1'b0, 3000,
                                                   16000))
  `TBL_TEST("weight_equal_ports", test_fault_weights(32'h0101_0101, 32'h0101_0101, 256, 1'b0, 3000,
                                                     16000))
  `TBL_TEST("weight_ratio_ports", test_fault_weights(32'h2010_0804, 32'h0101_0101, 256, 1'b0, 3000,
                                                     16000))
  `TBL_TEST("weight_ratio_vcs", test_fault_weights(32'h0101_0101, 32'h2010_0804, 256, 1'b1, 3000,
                                                   30000))
  `TBL_TEST("weight_vcs_at_peer", test_fault_vc_shares(32'h2010_0804, 256, 3000, 10000))
  `TBL_TEST("merged_read_status", test_fault_merged_status(txns))
  `TBL_TEST("restart_under_responses", test_fault_restart(8, txns))
  `TBL_TEST("class_limit_lowered", test_fault_class_limit())
  `TBL_TEST("weight_rewrite_traffic", test_fault_weight_rewrite(txns, 600))
  `TBL_TEST("four_class_writes", test_class_writes(1'b0, 32'h0101_0101))
  `TBL_TEST("four_class_writes_weighted", test_class_writes(1'b1, 32'h2010_0804))
  `TBL_TEST("weight_port_paced_62", test_review_port_paced_62(1'b0))
  `TBL_TEST("weight_port_paced_62_full", test_review_port_paced_62(1'b1))
  `TBL_TEST("write_four_classes_mixed", test_mixed_writes(1'b0))
  `TBL_TEST("write_one_class_mixed", test_mixed_writes(1'b1))
  `TBL_TEST_UNKNOWN

endmodule
