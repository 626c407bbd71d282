// Mixed-length write tests

localparam int MIXED_WARMUP = 4000;
localparam int MIXED_WINDOW = 30000;
localparam int MIXED_DEPTH = 8;
localparam int MIXED_BLOCK_BYTES = 256;
localparam int MIXED_REGION_BLOCKS = 4096;
localparam int MIXED_REPORT_EVERY = 5000;

bit mixed_feed = 1'b0;
bit mixed_one_class = 1'b0;
bit [63:0] mixed_rng[NUM_PORT];
int mixed_index[NUM_PORT] = '{default: 0};
longint mixed_short[NUM_PORT] = '{default: 0};
longint mixed_long[NUM_PORT] = '{default: 0};

function automatic int mixed_class(int port);
  return mixed_one_class ? 0 : port;
endfunction

// Write data taken at HBM 1 from one port of instance 0, AXI ID {port, class}
function automatic longint mixed_peer_bytes(int port);
  return g_inst[1].u_hbm.wr_bytes_id[4*port+mixed_class(port)];
endfunction

// Writes waiting in the address queue of each port of instance 0
function automatic int mixed_queued(int port);
  case (port)
    0: return g_inst[0].g_port[0].u_master.aw_q.size();
    1: return g_inst[0].g_port[1].u_master.aw_q.size();
    2: return g_inst[0].g_port[2].u_master.aw_q.size();
    default: return g_inst[0].g_port[3].u_master.aw_q.size();
  endcase
endfunction

// Queue the next write of a port: 128 or 256 B drawn at random, in a 256 B block of its own
function automatic void mixed_request(int port);
  txn_t t;
  bit   long_burst;

  // Stop before the region wraps onto a block whose write is still outstanding
  if (outstanding[port] >= MIXED_REGION_BLOCKS) begin
    fail($sformatf(
         "port %0d has %0d writes outstanding, more than its region's blocks",
         port,
         outstanding[port]
         ));
    return;
  end
  long_burst = rng_next(mixed_rng[port]) % 64'd2 == 64'd1;
  t = '0;
  t.is_write = 1'b1;
  t.id = 6'd0;
  t.qos = {2'(mixed_class(port)), 2'b00};
  t.user = die_id[peer(0)];
  t.exp_resp = RESP_OKAY;
  t.addr = region_base(port) + 48'((mixed_index[port] % MIXED_REGION_BLOCKS) * MIXED_BLOCK_BYTES);
  t.size = 3'd6;
  t.len = long_burst ? 8'd3 : 8'd1;
  t.burst = BURST_INCR;
  mixed_index[port]++;
  if (long_burst) mixed_long[port]++;
  else mixed_short[port]++;
  case (port)
    0: g_inst[0].g_port[0].u_master.enqueue(t);
    1: g_inst[0].g_port[1].u_master.enqueue(t);
    2: g_inst[0].g_port[2].u_master.enqueue(t);
    default: g_inst[0].g_port[3].u_master.enqueue(t);
  endcase
endfunction

// Keep every port of instance 0 at its queue depth
always @(negedge clk)
  if (mixed_feed)
    for (int p = 0; p < NUM_PORT; p++) if (mixed_queued(p) < MIXED_DEPTH) mixed_request(p);

function automatic real mixed_used_now();
  if (cstat[0].flits == 0) return 0.0;
  return 100.0 * real'(cstat[0].msg_slots) / real'(15 * cstat[0].flits);
endfunction

// Four ports of 128 and 256 B writes, port p on class p or all on class 0, measured at the peer
task automatic test_mixed_writes(bit one_class);
  longint start[NUM_PORT], moved[NUM_PORT];
  longint total, used, capacity, issued, answered, short_count, long_count;
  real used_pct;
  mixed_one_class = one_class;
  for (int p = 0; p < NUM_PORT; p++) mixed_rng[p] = rng_seed(800 + p);

  // Let HBM 1 take every beat at once and answer within 20 cycles
  for (int i = 0; i < NUM_INST; i++) begin
    hcfg[i].ready_pct   = 100;
    hcfg[i].rgap_pct    = 0;
    hcfg[i].min_latency = 1;
    hcfg[i].max_latency = 20;
  end
  for (int p = 0; p < NUM_PORT; p++) begin
    mcfg[p] = default_master_cfg();
    mcfg[p].bready_pct = 100;
    mcfg[p].rready_pct = 100;
  end
  reset_both(20);
  bring_up();
  iso_cap = '{default: ISO_SHARED_SLOTS};
  $display(
      "%s settings: every register of both instances at reset, latency %0d each way, warm-up %0d cycles, window %0d cycles",
      test_name, ccfg[0].latency, MIXED_WARMUP, MIXED_WINDOW);
  $display(
      "%s: instance 0 ports 0 to 3 keep %0d writes queued, INCR bursts of 128 or 256 B drawn one by one (AWSIZE 6, AWLEN 1 or 3, every strobe set), AXI ID 0 on each port, %s",
      test_name, MIXED_DEPTH, one_class ? "every port on class 0" : "port p on class p");
  $display(
      "%s: port p's k-th write at its region base + 256 * k, a 256 B block of its own; HBM 1 takes every AW and W beat at once and answers within 20 cycles",
      test_name);

  // Start the ports and warm up
  mixed_feed = 1'b1;
  $display("[cycle %0d] %s: ports started", cycle, test_name);
  wait_cycles(MIXED_WARMUP);

  // Measure the link from instance 0 and the write data taken at HBM 1
  for (int p = 0; p < NUM_PORT; p++) start[p] = mixed_peer_bytes(p);
  open_window();
  $display("[cycle %0d] %s: measuring 0->1 for %0d cycles after %0d", cycle, test_name,
           MIXED_WINDOW, MIXED_WARMUP);
  for (int part = 0; part < MIXED_WINDOW / MIXED_REPORT_EVERY; part++) begin
    wait_cycles(MIXED_REPORT_EVERY);
    total = 0;
    for (int p = 0; p < NUM_PORT; p++) total += mixed_peer_bytes(p) - start[p];
    $display(
        "[cycle %0d] %s: %0d of %0d cycles measured, flit capacity used 0->1 so far %0.2f%%, %0.1f B per cycle at HBM 1",
        cycle, test_name, (part + 1) * MIXED_REPORT_EVERY, MIXED_WINDOW, mixed_used_now(),
        real'(total) / real'((part + 1) * MIXED_REPORT_EVERY));
  end
  total = 0;
  for (int p = 0; p < NUM_PORT; p++) begin
    moved[p] = mixed_peer_bytes(p) - start[p];
    total += moved[p];
  end
  close_window();
  used = cstat[0].msg_slots;
  capacity = 15 * cstat[0].flits;
  report_link(0, test_name, 1'b1);
  report_link(1, test_name, 1'b0);
  $display("FIGURE %s: %0.1f B of write data per cycle at HBM 1 (%0d B in %0d cycles)", test_name,
           real'(total) / real'(MIXED_WINDOW), total, MIXED_WINDOW);
  for (int p = 0; p < NUM_PORT; p++)
    $display(
        "FIGURE %s port %0d class %0d: %0.2f B per cycle at HBM 1 (%0d B)",
        test_name,
        p,
        mixed_class(
            p
        ),
        real'(moved[p]) / real'(MIXED_WINDOW),
        moved[p]
    );

  // Stop the ports, then check the memory, every response and the receive buffers
  mixed_feed = 1'b0;
  iso_drain(test_name);
  final_checks(1'b1);
  iso_pool_checks();
  report_transactions();
  issued = 0;
  answered = 0;
  short_count = 0;
  long_count = 0;
  for (int p = 0; p < NUM_PORT; p++) begin
    issued += mstat[p].generated;
    answered += wr_done[p];
    short_count += mixed_short[p];
    long_count += mixed_long[p];
  end
  $display(
      "FIGURE %s: %0d writes issued on instance 0 (%0d of 128 B, %0d of 256 B), %0d answered OKAY",
      test_name, issued, short_count, long_count, answered);
  if (issued == 0 || answered != issued)
    fail($sformatf("%0d writes issued on instance 0 and %0d answered", issued, answered));
  if (short_count == 0 || long_count == 0)
    fail($sformatf("the draw gave %0d writes of 128 B and %0d of 256 B", short_count, long_count));
  if (total == 0) fail("no write data reached HBM 1 in the measured window");

  // Fail a link that carries less than the use case's share of its flit capacity
  used_pct = (capacity > 0) ? 100.0 * real'(used) / real'(capacity) : 0.0;
  if (capacity == 0 || used_pct < tbl_tb_share_ref::LINK_USE_TARGET)
    fail($sformatf(
         "flit capacity used 0->1 %s, target >= %0.0f%%",
         pct(
             used, capacity
         ),
         tbl_tb_share_ref::LINK_USE_TARGET
         ));
endtask

// Watchdogs of the tests in this file
function automatic bit mixed_setup();
  case (test_name)
    "write_four_classes_mixed", "write_one_class_mixed": watchdog = 80000;
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction
