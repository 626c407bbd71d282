// Switch-port reference model and scoreboard

package tbl_tb_sw_ref;

  import tbl_tb_ref::*;

  localparam int NUM_VC = 8;
  localparam int MAX_SLOTS = 19;
  localparam int BEAT_SLOTS = 8;

  localparam bit [1:0] OP_RD_REQ = 2'd0;
  localparam bit [1:0] OP_WR_REQ = 2'd1;
  localparam bit [1:0] OP_RD_RSP = 2'd2;
  localparam bit [1:0] OP_WR_RSP = 2'd3;

  // The sender writes the pool it charged into header bit 5, so it is left out of the compare
  localparam bit [127:0] HEADER_COMPARE_MASK = ~(128'h1 << 5);

  // Largest charge of one message, a read request for 16 data slots
  localparam int MAX_READ_CHARGE = 17;

  typedef struct packed {
    bit [MAX_SLOTS-1:0][127:0] slot;
    int nslots;
    int serial;
    bit may_lose;
    bit withheld;
    longint accept_cycle;
  } msg_t;

  // Source settings, written by the test
  typedef struct packed {
    int target;
    int gap_pct;
    int min_data;
    int max_data;
    int partial_pct;
    bit go;
  } src_cfg_t;

  typedef struct packed {
    int ready_pct;
    bit hold;
  } sink_cfg_t;

  // Slot monitor counters, copied every cycle from each instance
  typedef struct packed {
    longint unsigned flits;
    longint unsigned slots_msg;
    longint unsigned slots_no_msg;
    longint unsigned slots_credit;
    longint unsigned slots_replay_full;
    longint unsigned slots_replayed;
    longint unsigned slots_control;
    longint unsigned peak_shared;
    bit [NUM_VC-1:0][63:0] peak_vc;
    bit [NUM_VC-1:0][63:0] vc_occ;
    bit [NUM_VC-1:0][1:0][63:0] freed;
    bit [NUM_VC-1:0][1:0][63:0] returned;
  } mon_t;

  src_cfg_t scfg[NUM_INST][NUM_VC];
  sink_cfg_t kcfg[NUM_INST][NUM_VC];
  mon_t mon[NUM_INST];

  // Expected messages, indexed by the sending instance and VC
  msg_t exp_q[NUM_INST][NUM_VC][$];

  // Messages built by a test, sent ahead of the random ones
  msg_t force_q[NUM_INST][NUM_VC][$];
  int withheld[NUM_INST][NUM_VC];

  // Progress and measured counts, indexed by the sending instance and VC
  int generated[NUM_INST][NUM_VC];
  int accepted[NUM_INST][NUM_VC];
  int delivered[NUM_INST][NUM_VC];
  int lost_in_reset[NUM_INST][NUM_VC];
  longint window_slots[NUM_INST][NUM_VC];
  longint window_msgs[NUM_INST][NUM_VC];
  longint window_charge[NUM_INST][NUM_VC];
  longint tx_stall[NUM_INST][NUM_VC];
  bit measure = 1'b0;

  // Cover counts
  int cover_op[4];
  int cover_strobe[3];
  int cover_beats[4];

  function automatic src_cfg_t default_src_cfg();
    src_cfg_t c;
    c.target = 0;
    c.gap_pct = 20;
    c.min_data = 4;
    c.max_data = 16;
    c.partial_pct = 10;
    c.go = 1'b0;
    return c;
  endfunction

  function automatic sink_cfg_t default_sink_cfg();
    sink_cfg_t c;
    c.ready_pct = 85;
    c.hold = 1'b0;
    return c;
  endfunction

  // Seed a model's stream from +seed and the stream number
  // The shared seeding adds the seed to an odd multiple of the stream and then sets bit 0,
  // so seeds 1 and 2 give the same sequence on every even stream. Mixing the seed through
  // its own multiplier keeps every pair of seeds apart on every stream.
  function automatic bit [63:0] sw_rng_seed(int stream);
    bit [63:0] state;
    state = (64'(seed_value()) * 64'hD1B5_4A32_D192_ED03) ^
        (64'(stream + 1) * 64'h9E37_79B9_7F4A_7C15);
    state |= 64'h1;
    for (int i = 0; i < 8; i++) void'(rng_next(state));
    return state;
  endfunction

  function automatic int rand_range(ref bit [63:0] state, input int low, input int high);
    return low + int'(rng_next(state) % 64'(high - low + 1));
  endfunction

  // Build one random message of a VC's traffic class
  function automatic msg_t make_msg(ref bit [63:0] state, input int inst, input int vc,
                                    input src_cfg_t cfg);
    msg_t m;
    bit [127:0] header;
    bit [255:0] strobe;
    bit [1:0] op;
    int ndata, nstrb, first_slot;
    bit partial;

    op = 2'(rng_next(state) % 2);
    if (vc >= 4) op += 2'd2;
    ndata = (op == OP_WR_REQ || op == OP_RD_RSP) ? rand_range(state, cfg.min_data, cfg.max_data) :
        0;
    partial = (op == OP_WR_REQ) && rand_range(state, 0, 99) < cfg.partial_pct;
    nstrb = partial ? ((ndata > 8) ? 2 : 1) : 0;

    // Fill the header fields
    header = '0;
    header[1:0] = op;
    header[4:2] = 3'(vc);
    header[5] = rng_next(state) % 2 == 1;
    header[10:6] = 5'(ndata);
    header[11] = partial;
    header[13:12] = 2'(rng_next(state));
    header[23:14] = 10'(rng_next(state));
    header[31:24] = die_id[inst];
    header[39:32] = die_id[1-inst];
    if (op == OP_RD_RSP || op == OP_WR_RSP) header[41:40] = 2'(rng_next(state));
    if (op == OP_RD_REQ) header[46:42] = 5'(rand_range(state, cfg.min_data, cfg.max_data));
    first_slot = rand_range(state, 0, 16 - ((op == OP_RD_REQ) ? int'(header[46:42]) : ndata));
    header[95:48] = {40'(rng_next(state)), 4'(first_slot), 4'h0};
    m.slot[0] = header;
    m.nslots = 1 + nstrb + ndata;

    // Strobes: every covered slot keeps a written byte, and at least one byte is skipped
    strobe = '0;
    if (partial) begin
      for (int d = 0; d < ndata; d++) begin
        strobe[16*d+:16] = 16'(rng_next(state)) | 16'h0001;
        if (rng_next(state) % 4 == 0) strobe[16*d+:16] = 16'hFFFF;
      end
      strobe[16*int'(rng_next(state)%64'(ndata))+1] = 1'b0;
    end
    for (int k = 0; k < nstrb; k++) m.slot[1+k] = strobe[128*k+:128];

    // Data slots, zero where a byte is not written
    for (int d = 0; d < ndata; d++) begin
      bit [127:0] data;
      data[127:64] = rng_next(state);
      data[63:0]   = rng_next(state);
      if (partial) for (int b = 0; b < 16; b++) if (!strobe[16*d+b]) data[8*b+:8] = 8'h00;
      m.slot[1+nstrb+d] = data;
    end
    for (int k = m.nslots; k < MAX_SLOTS; k++) m.slot[k] = '0;

    cover_op[op]++;
    cover_strobe[nstrb]++;
    cover_beats[(m.nslots+BEAT_SLOTS-1)/BEAT_SLOTS]++;
    m.may_lose = 1'b0;
    m.withheld = 1'b0;
    m.serial = generated[inst][vc];
    m.accept_cycle = -1;
    return m;
  endfunction

  // Arbitration charge of a message: its slots, or a read request's response size
  function automatic int message_charge(msg_t m);
    if (m.slot[0][1:0] == OP_RD_REQ) return 1 + int'(m.slot[0][46:42]);
    return m.nslots;
  endfunction

  function automatic string describe(msg_t m);
    return $sformatf("%0d slots, header %h", m.nslots, m.slot[0]);
  endfunction

  function automatic bit same_msg(msg_t a, msg_t b);
    if (a.nslots != b.nslots) return 1'b0;
    if ((a.slot[0] & HEADER_COMPARE_MASK) != (b.slot[0] & HEADER_COMPARE_MASK)) return 1'b0;
    for (int k = 1; k < a.nslots; k++) if (a.slot[k] != b.slot[k]) return 1'b0;
    return 1'b1;
  endfunction

  // Record a message the link took whole
  // A withheld message is one the channel makes malformed, so the peer must not deliver it
  function automatic void msg_taken(int inst, int vc, msg_t m);
    m.accept_cycle = cycle;
    if (m.withheld) withheld[inst][vc]++;
    else exp_q[inst][vc].push_back(m);
    accepted[inst][vc]++;
  endfunction

  // Check a message delivered by instance dst on a VC against what the peer took
  function automatic void msg_delivered(int dst, int vc, msg_t m);
    int src, found;
    src = 1 - dst;
    if (measure) begin
      window_slots[src][vc] += longint'(m.nslots);
      window_msgs[src][vc]++;
      window_charge[src][vc] += longint'(message_charge(m));
    end

    // Skip messages that a reset was allowed to lose
    while (exp_q[src][vc].size() > 0 && exp_q[src][vc][0].may_lose && !same_msg(
        exp_q[src][vc][0], m
    )) begin
      lost_in_reset[src][vc]++;
      void'(exp_q[src][vc].pop_front());
    end
    if (exp_q[src][vc].size() == 0) begin
      fail($sformatf(
           "instance %0d VC %0d: delivered a message with none expected (%s)", dst, vc, describe(m)
           ));
      return;
    end
    if (same_msg(exp_q[src][vc][0], m)) begin
      void'(exp_q[src][vc].pop_front());
      delivered[src][vc]++;
      return;
    end

    // Tell a reordered message from a corrupted or duplicated one
    found = -1;
    for (int k = 0; k < exp_q[src][vc].size(); k++)
    if (found < 0 && same_msg(exp_q[src][vc][k], m)) found = k;
    if (found > 0) begin
      fail($sformatf(
           "instance %0d VC %0d: message %0d delivered and the %0d older ones before it lost, first %s",
           dst,
           vc,
           exp_q[src][vc][found].serial,
           found,
           describe(
               exp_q[src][vc][0]
           )
           ));
      for (int k = 0; k <= found; k++) void'(exp_q[src][vc].pop_front());
      delivered[src][vc]++;
    end else begin
      fail($sformatf(
           "instance %0d VC %0d: delivered %s, expected message %0d %s",
           dst,
           vc,
           describe(
               m
           ),
           exp_q[src][vc][0].serial,
           describe(
               exp_q[src][vc][0]
           )
           ));
      for (int k = 0; k < m.nslots && k < exp_q[src][vc][0].nslots; k++)
      if (m.slot[k] != exp_q[src][vc][0].slot[k])
        $display("  slot %0d: delivered %h, expected %h", k, m.slot[k], exp_q[src][vc][0].slot[k]);
    end
  endfunction

  // Let a reset lose the messages one side took before a given cycle
  function automatic int mark_may_lose(int inst, longint cutoff);
    int marked = 0;
    for (int v = 0; v < NUM_VC; v++)
    for (int k = 0; k < exp_q[inst][v].size(); k++)
    if (!exp_q[inst][v][k].may_lose && exp_q[inst][v][k].accept_cycle <= cutoff) begin
      exp_q[inst][v][k].may_lose = 1'b1;
      marked++;
    end
    return marked;
  endfunction

  function automatic int pending_msgs();
    int sum = 0;
    for (int i = 0; i < NUM_INST; i++) for (int v = 0; v < NUM_VC; v++) sum += exp_q[i][v].size();
    return sum;
  endfunction

  function automatic int pending_required();
    int sum = 0;
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < NUM_VC; v++)
    for (int k = 0; k < exp_q[i][v].size(); k++) if (!exp_q[i][v][k].may_lose) sum++;
    return sum;
  endfunction

  // Retire the messages a reset lost and fail on any other that never arrived
  function automatic void check_drained();
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < NUM_VC; v++) begin
      while (exp_q[i][v].size() > 0 && exp_q[i][v][0].may_lose) begin
        lost_in_reset[i][v]++;
        void'(exp_q[i][v].pop_front());
      end
      if (exp_q[i][v].size() > 0)
        fail($sformatf(
             "instance %0d VC %0d: %0d messages taken and never delivered, first %0d taken at cycle %0d",
             i,
             v,
             exp_q[i][v].size(),
             exp_q[i][v][0].serial,
             exp_q[i][v][0].accept_cycle
             ));
    end
  endfunction

  function automatic void clear_window();
    for (int i = 0; i < NUM_INST; i++)
    for (int v = 0; v < NUM_VC; v++) begin
      window_slots[i][v] = 0;
      window_msgs[i][v] = 0;
      window_charge[i][v] = 0;
      tx_stall[i][v] = 0;
    end
  endfunction

endpackage
