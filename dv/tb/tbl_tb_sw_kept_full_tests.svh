// Switch-port kept-full share tests

localparam int KEPT_FULL_DEPTH = 6;
localparam int KEPT_FULL_REPORT_EVERY = 5000;

// Keep sources of instance 0 topped up every cycle to six waiting messages of one length
bit [NUM_VC-1:0] kept_vcs = '0;
bit [NUM_VC-1:0] kept_listed = '0;
int kept_nslots[NUM_VC];

// Add a source kept full with messages of one length
function automatic void kept_source(int vc, int nslots);
  kept_listed[vc] = 1'b1;
  kept_nslots[vc] = nslots;
endfunction

// Name the messages that a source sends
function automatic bit [1:0] kept_op(int vc);
  if (vc < 4) return OP_WR_REQ;
  return (kept_nslots[vc] == 1) ? OP_WR_RSP : OP_RD_RSP;
endfunction

function automatic string kept_kind(int vc);
  if (vc < 4) return "write requests";
  return (kept_nslots[vc] == 1) ? "write responses" : "read responses";
endfunction

// Top up every running source before the clock edge
always @(negedge clk) begin
  for (int v = 0; v < NUM_VC; v++)
  if (kept_vcs[v])
    while (force_q[0][v].size() < KEPT_FULL_DEPTH)
    force_q[0][v].push_back(build_msg(
                            0, v, kept_op(v), kept_nslots[v] - 1, 1'b0, 10'(fault_random())));
end

// Count the message slots that the peer took in the window so far
function automatic real kept_delivered();
  real total = 0.0;
  for (int v = 0; v < NUM_VC; v++) if (kept_listed[v]) total += real'(window_slots[0][v]);
  return total;
endfunction

// Print the running figures of the window
function automatic void kept_progress(longint cycles);
  real   total;
  string line;
  total = kept_delivered();
  line  = "";
  for (int v = 0; v < NUM_VC; v++)
  if (kept_listed[v])
    line = {
      line, $sformatf(", VC %0d %0.2f%%", v, share_percent(real'(window_slots[0][v]), total))
    };
  $display(
      "[cycle %0d] %s: %0d of the window's cycles, %0.3f message slots per cycle at the peer (%0.2f%% of the flit capacity)%s",
      cycle, test_name, cycles, total / real'(cycles), share_percent(total / real'(cycles),
                                                                     link_slot_rate()), line);
endfunction

// Run the listed sources against the weights, written before the link comes up, and check
// the flit capacity used and each share at the peer
task automatic test_kept_full(int latency_cycles, bit [31:0] weight_lo, bit [31:0] weight_hi,
                              int warmup, int cycles);
  int vc[$];
  int weight[], nslots[];
  real limit[], at_link[], window_limit[], expected[];
  real offered, total, window, peer_use, measured_pct, expected_pct;
  bit [31:0] value;
  string verdict;

  // Limit each source to its stream's one beat a cycle
  for (int v = 0; v < NUM_VC; v++) if (kept_listed[v]) vc.push_back(v);
  weight  = new[vc.size()];
  nslots  = new[vc.size()];
  limit   = new[vc.size()];
  offered = 0.0;
  foreach (vc[k]) begin
    weight[k] = weight_of(weight_lo, weight_hi, vc[k]);
    nslots[k] = kept_nslots[vc[k]];
    limit[k]  = stream_slot_rate(nslots[k]);
    offered += limit[k];
  end
  fair_shares(link_slot_rate(), weight, limit, at_link);

  // Print the stimulus before traffic starts
  $display(
      "%s settings: seed %0d, latency %0d, VC_WEIGHT_LO %h, VC_WEIGHT_HI %h on instance 0 before link up, sinks always ready, offered %0.3f slots per cycle against the link's %0.3f, warm-up %0d cycles, window %0d cycles",
      test_name, seed_value(), ccfg[0].latency, weight_lo, weight_hi, offered, link_slot_rate(),
      warmup, cycles);
  foreach (vc[k])
    $display(
        "%s source VC %0d: weight %0d, %0d-slot %s, kept at %0d waiting, at most %0.3f slots per cycle, %0.3f at the full link (%0.2f%%)",
        test_name,
        vc[k],
        weight[k],
        nslots[k],
        kept_kind(
            vc[k]
        ),
        KEPT_FULL_DEPTH,
        limit[k],
        at_link[k],
        share_percent(
            at_link[k], link_slot_rate()
        )
    );

  // Refuse a stimulus that the checks below do not apply to
  if (ccfg[0].latency != latency_cycles || ccfg[1].latency != latency_cycles)
    fail($sformatf(
         "the test needs a latency of %0d cycles each way, +latency gives %0d",
         latency_cycles,
         ccfg[0].latency
         ));
  if (offered < link_slot_rate())
    fail($sformatf(
         "the sources offer %0.3f slots per cycle, less than the link's %0.3f",
         offered,
         link_slot_rate()
         ));

  // Write the weights, then bring the link up
  set_sinks(100);
  set_gaps(0);
  reset_both(20);
  apb_write(0, REG_VC_WEIGHT_LO, weight_lo);
  apb_write(0, REG_VC_WEIGHT_HI, weight_hi);
  bring_up();
  apb_read(0, REG_VC_WEIGHT_LO, value);
  if (value != weight_lo) fail($sformatf("VC_WEIGHT_LO reads %h after link up", value));
  apb_read(0, REG_VC_WEIGHT_HI, value);
  if (value != weight_hi) fail($sformatf("VC_WEIGHT_HI reads %h after link up", value));

  // Start the sources and measure after the warm-up
  kept_vcs = kept_listed;
  $display("[cycle %0d] %s: sources started", cycle, test_name);
  wait_cycles(warmup);
  open_window();
  for (int done = 0; done < cycles; done += KEPT_FULL_REPORT_EVERY) begin
    wait_cycles((cycles - done < KEPT_FULL_REPORT_EVERY) ? cycles - done : KEPT_FULL_REPORT_EVERY);
    kept_progress(cycle - window_start);
  end
  close_window();
  report_slots(test_name, 0, 1'b0);

  // Check the link's use, by the slot monitor and by what the peer took
  window = real'(window_end - window_start);
  total = kept_delivered();
  peer_use = share_percent(total, link_slot_rate() * window);
  figure_min($sformatf("%s flit capacity used 0->1", test_name),
             longint'(mon_end[0].slots_msg - mon_start[0].slots_msg),
             15 * longint'(mon_end[0].flits - mon_start[0].flits), LINK_USE_TARGET);
  $display(
      "FIGURE %s message slots taken at the peer: %0.0f in %0.0f cycles, %0.3f per cycle of the link's %0.3f, %0.2f%% of the flit capacity, target >= %0.0f%%: %s",
      test_name, total, window, total / window, link_slot_rate(), peer_use, LINK_USE_TARGET,
      (peer_use >= LINK_USE_TARGET) ? "met" : "MISS");
  if (window_capacity() < LINK_USE_TARGET || peer_use < LINK_USE_TARGET)
    fail($sformatf(
         "flit capacity used %0.2f%% (%0.2f%% at the peer) against %0.0f%% with %0.3f slots per cycle offered",
         window_capacity(),
         peer_use,
         LINK_USE_TARGET,
         offered
         ));

  // Check each share against the weighted max-min shares of what the peer took
  if (total == 0.0) fail("no message slot delivered in the window");
  window_limit = new[vc.size()];
  foreach (vc[k]) window_limit[k] = limit[k] * window;
  fair_shares(total, weight, window_limit, expected);
  foreach (vc[k]) begin
    measured_pct = share_percent(real'(window_slots[0][vc[k]]), total);
    expected_pct = share_percent(expected[k], total);
    verdict = (total > 0.0 && share_within(measured_pct, expected_pct)) ? "met" : "MISS";
    $display(
        "FIGURE %s VC %0d weight %0d, %0d-slot messages: %0.2f%% of message slots (%0d of %0.0f) in %0.0f cycles, expected %0.2f%% (%0.2f%% at the full link), off by %0.2f points (%0.2f%% of its share), target within %0.0f%% of its share: %s",
        test_name, vc[k], weight[k], nslots[k], measured_pct, window_slots[0][vc[k]], total, window,
        expected_pct, share_percent(at_link[k], link_slot_rate()), measured_pct - expected_pct,
        share_percent(measured_pct - expected_pct, expected_pct), SHARE_ALLOWANCE_PERCENT, verdict);
    if (verdict != "met")
      fail($sformatf(
           "VC %0d got %0.2f%% of the slots against a weighted max-min share of %0.2f%%",
           vc[k],
           measured_pct,
           expected_pct
           ));
  end

  // Stop the sources and check that every message arrived whole and in order
  kept_vcs = '0;
  for (int v = 0; v < NUM_VC; v++) while (force_q[0][v].size() > 0) @(posedge clk);
  drain(test_name);
  final_checks(1'b1);
endtask

// VC 4 at 62 kept full with 1-slot write responses beside 11- and 4-slot writes, L = 100
task automatic test_weight_62_kept_full_l100();
  kept_source(4, 1);
  kept_source(0, 11);
  kept_source(2, 4);
  test_kept_full(100, 32'h0101_0101, 32'h0101_013E, 3000, 30000);
endtask

// VC 0 at 255 beside seven VCs at 3, all kept full with 17-slot messages, L = 20
task automatic test_weight_255_3_17_kept_full();
  for (int v = 0; v < NUM_VC; v++) kept_source(v, 17);
  test_kept_full(20, 32'h0303_03FF, 32'h0303_0303, 3000, 60000);
endtask
