// Endpoint reference model and scoreboard

package tbl_tb_ref;

  localparam int NUM_INST = 2;
  localparam int NUM_PORT = 4;
  localparam int NUM_MASTER = NUM_INST * NUM_PORT;
  localparam int NUM_ID = 64;
  localparam int LINE_BYTES = 512;
  localparam int NUM_LINES = 2048;

  localparam bit [1:0] BURST_FIXED = 2'd0;
  localparam bit [1:0] BURST_INCR = 2'd1;
  localparam bit [1:0] BURST_WRAP = 2'd2;
  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;

  typedef struct packed {
    bit        is_write;
    bit        is_fixed;
    bit [5:0]  id;
    bit [47:0] addr;
    bit [7:0]  len;
    bit [2:0]  size;
    bit [1:0]  burst;
    bit [3:0]  qos;
    bit [7:0]  user;
    bit [1:0]  exp_resp;
    bit        has_line;
    bit [11:0] line;
    bit [31:0] serial;
    bit        accepted;
    bit        may_fail;
    bit        end_slverr;
    bit [31:0] accept_cycle;
    bit        all_slverr;
  } txn_t;

  // Requester settings, written by the test before it raises go
  typedef struct packed {
    int mode;
    int target;
    int write_pct;
    int narrow_pct;
    int wrap_pct;
    int partial_pct;
    int fixed_pct;
    int min_bytes;
    int max_bytes;
    int qos_change_pct;
    int bready_pct;
    int rready_pct;
    int max_outstanding;
    int stream_start;
    int force_class;
    int class_every;
    int only_id;
    bit go;
  } master_cfg_t;

  localparam int MODE_IDLE = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_STREAM_WR = 2;
  localparam int MODE_STREAM_RD = 3;
  localparam int MODE_SAME_ID = 4;

  // Requester progress
  typedef struct packed {
    int     generated;
    int     aw_sent;
    int     ar_sent;
    int     w_sent;
    longint aw_first_cycle;
    longint w_first_cycle;
    longint ar_first_cycle;
    int     queued;
    longint aw_stall;
    longint w_stall;
    longint ar_stall;
  } master_stat_t;

  // HBM model settings and counts
  typedef struct packed {
    int ready_pct;
    int rgap_pct;
    int min_latency;
    int max_latency;
  } hbm_cfg_t;

  typedef struct packed {
    int     wr_bursts;
    int     rd_bursts;
    longint wr_bytes;
    longint rd_bytes;
    int     boundary_errors;
    int     active;
    int     max_active;
    int     pending;
  } hbm_stat_t;

  // Channel settings and the counts of flits sent while measure is set
  typedef struct packed {
    int latency;
    int corrupt_one_in;
    int drop_one_in;
    int drop_burst;
    int corrupt_run;
    int wrap_drops;
    bit [7:0] corrupt_types;
    bit drop_now;
    bit drop_all;
    bit measure;
    bit check_format;
    int forge_sync;
    bit drop_init_open;
    int drop_after_credit;
    bit [7:0] corrupt_next_of;
    bit [7:0] swap_pool_vcs;
    bit resize_init;
    bit [7:0][12:0] init_reserved;
    bit [12:0] init_shared;
    bit malform_armed;
    bit [2:0] malform_vc;
    bit [9:0] malform_tag;
    bit [4:0] malform_data;
    bit malform_partial;
    int malform_strobe_at;
  } chan_cfg_t;

  typedef struct packed {
    longint         flits;
    longint         data_flits;
    longint         idle_flits;
    longint         credit_flits;
    longint         sync_flits;
    longint         init_flits;
    longint         msg_slots;
    longint         three_write_flits;
    longint         whole_writes;
    longint         all_flits;
    longint         all_data_flits;
    longint         new_slots;
    bit [7:0][31:0] corrupted_type;
    int             lost_data;
    int             seq_wraps;
    int             credit_wraps;
    int             replays;
    int             replayed_flits;
    int             credit_near_replay;
    int             syncs_checked;
    int             corrupted;
    int             dropped;
    int             format_errors;
    int             cut_flits;
    int             wrap_bursts;
    int             sync_run;
    int             sync_run_max;
    int             forged;
    int             init_open_dropped;
    int             credit_drops;
    int             weights_checked;
    int             weight_errors;
    int             rewritten;
    int             malformed;
    int             syncs_seen;
  } chan_stat_t;

  master_cfg_t mcfg[NUM_MASTER];
  master_stat_t mstat[NUM_MASTER];
  hbm_cfg_t hcfg[NUM_INST];
  hbm_stat_t hstat[NUM_INST];
  chan_cfg_t ccfg[NUM_INST];
  chan_stat_t cstat[NUM_INST];

  function automatic master_cfg_t default_master_cfg();
    master_cfg_t c;
    c = '0;
    c.mode = MODE_IDLE;
    c.write_pct = 50;
    c.narrow_pct = 20;
    c.wrap_pct = 20;
    c.partial_pct = 10;
    c.min_bytes = 64;
    c.max_bytes = 256;
    c.qos_change_pct = 5;
    c.bready_pct = 80;
    c.rready_pct = 80;
    c.max_outstanding = 1024;
    c.force_class = -1;
    c.only_id = -1;
    return c;
  endfunction

  function automatic hbm_cfg_t default_hbm_cfg();
    hbm_cfg_t c;
    c.ready_pct = 90;
    c.rgap_pct = 5;
    c.min_latency = 20;
    c.max_latency = 120;
    return c;
  endfunction

  function automatic chan_cfg_t default_chan_cfg();
    chan_cfg_t c;
    c.latency = 200;
    c.corrupt_one_in = 0;
    c.drop_one_in = 0;
    c.drop_burst = 8;
    c.corrupt_run = 0;
    c.wrap_drops = 0;
    c.corrupt_types = 8'hFF;
    c.corrupt_next_of = 8'h00;
    c.drop_now = 1'b0;
    c.drop_all = 1'b0;
    c.measure = 1'b0;
    c.check_format = 1'b1;
    c.forge_sync = 0;
    c.drop_init_open = 1'b0;
    c.drop_after_credit = 0;
    c.swap_pool_vcs = 8'h00;
    c.resize_init = 1'b0;
    c.init_reserved = '0;
    c.init_shared = 13'd0;
    c.malform_armed = 1'b0;
    c.malform_vc = 3'd0;
    c.malform_tag = 10'd0;
    c.malform_data = 5'd0;
    c.malform_partial = 1'b0;
    c.malform_strobe_at = 0;
    return c;
  endfunction

  // Run state shared by the models
  int errors = 0;
  string first_message = "";
  int max_printed = 40;
  longint cycle = 0;
  bit [7:0] die_id[NUM_INST];

  // PORT_WEIGHT of each instance as last written, and the value it replaced
  localparam bit [31:0] PORT_WEIGHT_RESET = 32'h0101_0101;
  bit [31:0] port_weight[NUM_INST] = '{default: PORT_WEIGHT_RESET};
  bit [31:0] port_weight_before[NUM_INST] = '{default: PORT_WEIGHT_RESET};

  // Every PORT_WEIGHT value since reset, because a read request takes the weight
  // when its port forms the header and may then wait in the port's queue
  bit [31:0] port_weight_seen[NUM_INST][$];

  // Expected memory of each instance's HBM, one 64 B line per entry
  bit [511:0] exp_mem[bit [42:0]];

  // Bytes left undefined by a write that a reset cut short, until rewritten
  bit [63:0] unk_mem[bit [42:0]];

  // Outcomes of transactions caught by a reset
  int abandoned = 0;
  int reset_okay = 0;
  int reset_slverr = 0;
  int link_slverr = 0;

  // Slots of new data flits per sending instance and (VC, pool), modulo 8,192
  bit [12:0] credit_sent[NUM_INST][16];

  // Freed counts of the last sync flit each instance sent
  bit [12:0] sync_freed[NUM_INST][16];
  longint credit_check_after = 64'h7FFF_FFFF_FFFF_FFFF;

  // Outstanding transactions per (master, ID) in request order
  txn_t rd_pend[NUM_MASTER * NUM_ID][$];
  txn_t wr_pend[NUM_MASTER * NUM_ID][$];
  int rd_beat[NUM_MASTER * NUM_ID];
  bit line_busy[NUM_MASTER * NUM_LINES];
  int outstanding[NUM_MASTER];

  // Cover counts
  typedef struct packed {
    longint wrap;
    longint narrow;
    longint partial;
    longint fixed;
    longint class_change;
    longint class_change_busy;
    longint cross_id_reorder;
  } req_cover_t;

  typedef struct packed {
    bit [3:0][63:0] opcode;
    longint strobe1;
    longint strobe2;
    longint continued;
    bit [7:0][63:0] flit_type;
  } flit_cover_t;

  req_cover_t req_cover;
  flit_cover_t flit_cover[NUM_INST];

  // Completion counts
  int rd_done[NUM_MASTER];
  int wr_done[NUM_MASTER];
  int fixed_done[NUM_MASTER];

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_message = msg;
    if (errors <= max_printed) $display("ERROR [cycle %0d]: %s", cycle, msg);
    if (errors == max_printed) $display("ERROR: further errors are counted, not printed");
  endfunction

  // Step a xorshift64* generator
  function automatic bit [63:0] rng_next(ref bit [63:0] state);
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Seed a stream from +seed so that no model depends on initial block order
  function automatic longint seed_value();
    longint value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    return value;
  endfunction

  // Scramble a 64-bit value with the splitmix64 finalizer
  function automatic bit [63:0] mix64(bit [63:0] value);
    value += 64'h9E37_79B9_7F4A_7C15;
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  // Offset each seed's streams by a scrambled distance from seed 1. Adding the bare seed
  // let bit 0 cancel, so seeds 1 and 2 shared every even stream. Seed 1 keeps its streams.
  function automatic bit [63:0] rng_seed(int stream);
    bit [63:0] state;
    state = 64'h1 + mix64(64'(seed_value())) - mix64(64'h1);
    state = (state + 64'h9E37_79B9_7F4A_7C15 * 64'(stream + 1)) | 64'h1;
    for (int i = 0; i < 4; i++) void'(rng_next(state));
    return state;
  endfunction

  function automatic void note_port_weight(int inst, bit [31:0] value);
    port_weight_before[inst] = port_weight[inst];
    port_weight[inst] = value;
    port_weight_seen[inst].push_back(value);
  endfunction

  function automatic void reset_port_weight(int inst);
    port_weight_before[inst] = PORT_WEIGHT_RESET;
    port_weight[inst] = PORT_WEIGHT_RESET;
    port_weight_seen[inst].delete();
  endfunction

  // Check a read request's weight field against one PORT_WEIGHT value, where 0 counts as 1
  function automatic bit weight_matches(bit [7:0] field, bit [31:0] weights, int port);
    bit [7:0] weight;
    weight = weights[8*port+:8];
    return field == weight || (weight == 8'd0 && field == 8'd1);
  endfunction

  // Check a read request's weight field against every value since reset
  function automatic bit weight_seen(bit [7:0] field, int inst, int port);
    if (weight_matches(field, PORT_WEIGHT_RESET, port)) return 1'b1;
    foreach (port_weight_seen[inst][k])
    if (weight_matches(field, port_weight_seen[inst][k], port)) return 1'b1;
    return 1'b0;
  endfunction

  // Address map: master m owns 1 MB at (m+1) << 24, FIXED bursts go 8 MB above it
  function automatic bit [47:0] region_base(int m);
    return 48'(m + 1) << 24;
  endfunction

  function automatic bit [47:0] fixed_base(int m);
    return region_base(m) + 48'h80_0000;
  endfunction

  function automatic int region_owner(bit [47:0] addr);
    int m;
    m = int'(addr[47:24]) - 1;
    if (m < 0 || m >= NUM_MASTER) return -1;
    if (addr[23:20] != 4'h0) return -1;
    return m;
  endfunction

  function automatic bit in_fixed_region(bit [47:0] addr);
    int m;
    m = int'(addr[47:24]) - 1;
    return (m >= 0 && m < NUM_MASTER && addr[23] == 1'b1);
  endfunction

  // Contents of a line never written: a function of instance and address
  function automatic bit [511:0] pattern_line(int inst, bit [41:0] line);
    bit [511:0] value;
    for (int w = 0; w < 8; w++)
    value[64*w+:64] = {4'hA, 4'(inst), 3'(w), 11'h35B, line} ^ {line[20:0], 43'h0};
    return value;
  endfunction

  function automatic bit [42:0] mem_key(int inst, bit [47:0] addr);
    return {1'(inst), addr[47:6]};
  endfunction

  function automatic bit [511:0] exp_line(int inst, bit [47:0] addr);
    bit [42:0] key;
    key = mem_key(inst, addr);
    if (exp_mem.exists(key)) return exp_mem[key];
    return pattern_line(inst, addr[47:6]);
  endfunction

  function automatic void exp_write(int inst, bit [47:0] addr, bit [511:0] data, bit [63:0] strb);
    bit [511:0] line;
    bit [ 42:0] key;
    key  = mem_key(inst, addr);
    line = exp_line(inst, addr);
    for (int b = 0; b < 64; b++) if (strb[b]) line[8*b+:8] = data[8*b+:8];
    exp_mem[key] = line;
    if (unk_mem.exists(key)) unk_mem[key] &= ~strb;
  endfunction

  function automatic bit [63:0] unknown_bytes(int inst, bit [47:0] addr);
    bit [42:0] key;
    key = mem_key(inst, addr);
    return unk_mem.exists(key) ? unk_mem[key] : 64'h0;
  endfunction

  // Beat address of an AXI burst
  function automatic bit [47:0] beat_addr(bit [47:0] addr, bit [7:0] len, bit [2:0] size,
                                          bit [1:0] burst, int n);
    bit [47:0] bytes, aligned, total, lower;
    bytes   = 48'd1 << size;
    aligned = addr & ~(bytes - 1);
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP: begin
        total = bytes * (48'(len) + 1);
        lower = addr & ~(total - 1);
        return lower + ((addr - lower + 48'(n) * bytes) & (total - 1));
      end
      default: return (n == 0) ? addr : aligned + 48'(n) * bytes;
    endcase
  endfunction

  function automatic bit [63:0] lane_mask(bit [47:0] addr, bit [2:0] size);
    bit [63:0] ones;
    ones = (size >= 3'd6) ? {64{1'b1}} : ((64'd1 << (64'd1 << size)) - 64'd1);
    return ones << {addr[5:0] & ~((6'd1 << size) - 6'd1)};
  endfunction

  function automatic int peer(int inst);
    return 1 - inst;
  endfunction

  // Mark every byte lane of a write as undefined in the peer's memory
  function automatic void mark_unknown(int m, txn_t t);
    bit [47:0] a;
    bit [42:0] key;
    if (!t.is_write || t.is_fixed) return;
    for (int n = 0; n <= int'(t.len); n++) begin
      a = beat_addr(t.addr, t.len, t.size, t.burst, n);
      key = mem_key(peer(m / NUM_PORT), a);
      unk_mem[key] = unknown_bytes(peer(m / NUM_PORT), a) | lane_mask(a, t.size);
    end
  endfunction

  // Register a request in its ID's order queue
  function automatic void add_request(int m, txn_t t);
    int k;
    k = m * NUM_ID + int'(t.id);
    if (class_pending(k, t.qos[3:2])) req_cover.class_change_busy++;
    if (t.is_write) wr_pend[k].push_back(t);
    else rd_pend[k].push_back(t);
    if (t.has_line) line_busy[m*NUM_LINES+int'(t.line)] = 1'b1;
    outstanding[m]++;
  endfunction

  // Find a request of the ID outstanding on another class
  function automatic bit class_pending(int k, bit [1:0] class_value);
    for (int j = 0; j < wr_pend[k].size(); j++)
    if (wr_pend[k][j].qos[3:2] != class_value) return 1'b1;
    for (int j = 0; j < rd_pend[k].size(); j++)
    if (rd_pend[k][j].qos[3:2] != class_value) return 1'b1;
    return 1'b0;
  endfunction

  // Count a response that overtook an older request of another ID on its port
  function automatic void note_cross_id(int m, txn_t t);
    for (int k = m * NUM_ID; k < (m + 1) * NUM_ID; k++) begin
      if ((t.is_write && wr_pend[k].size() > 0 && wr_pend[k][0].serial < t.serial) ||
          (!t.is_write && rd_pend[k].size() > 0 && rd_pend[k][0].serial < t.serial)) begin
        req_cover.cross_id_reorder++;
        return;
      end
    end
  endfunction

  function automatic void retire(int m, txn_t t);
    note_cross_id(m, t);
    if (t.has_line) line_busy[m*NUM_LINES+int'(t.line)] = 1'b0;
    outstanding[m]--;
    if (t.is_fixed) fixed_done[m]++;
    else if (t.is_write) wr_done[m]++;
    else rd_done[m]++;
  endfunction

  // Note the address handshake of a request
  function automatic void note_accepted(int m, bit is_write, bit [5:0] id, bit [31:0] serial);
    int k;
    k = m * NUM_ID + int'(id);
    if (is_write) begin
      for (int j = 0; j < wr_pend[k].size(); j++)
      if (wr_pend[k][j].serial == serial) begin
        wr_pend[k][j].accepted = 1'b1;
        wr_pend[k][j].accept_cycle = 32'(cycle);
      end
    end else begin
      for (int j = 0; j < rd_pend[k].size(); j++)
      if (rd_pend[k][j].serial == serial) begin
        rd_pend[k][j].accepted = 1'b1;
        rd_pend[k][j].accept_cycle = 32'(cycle);
      end
    end
  endfunction

  // Require SLVERR of every request a port took before a link failure and has not answered
  function automatic int expect_link_error(int m, longint failed_at);
    int count = 0;
    for (int k = m * NUM_ID; k < (m + 1) * NUM_ID; k++) begin
      for (int j = 0; j < wr_pend[k].size(); j++)
      if (wr_pend[k][j].accepted && !wr_pend[k][j].is_fixed &&
          longint'(wr_pend[k][j].accept_cycle) < failed_at) begin
        wr_pend[k][j].end_slverr = 1'b1;
        wr_pend[k][j].may_fail   = 1'b0;
        count++;
      end

      // Leave a read whose first beats are already out to end either way
      for (int j = 0; j < rd_pend[k].size(); j++)
      if (rd_pend[k][j].accepted && !rd_pend[k][j].is_fixed &&
          longint'(rd_pend[k][j].accept_cycle) < failed_at && !(j == 0 && rd_beat[k] > 0)) begin
        rd_pend[k][j].end_slverr = 1'b1;
        rd_pend[k][j].may_fail   = 1'b0;
        count++;
      end
    end
    return count;
  endfunction

  // Apply the flush rule to every request a port took before a flush and has not answered. A
  // request taken at or after the cycle its responses stopped crossing the channel must end with
  // SLVERR on every beat; an earlier one may return OKAY beats with their data, or SLVERR.
  function automatic int mark_flush_outcome(int m, longint flush_at, longint cut_at,
                                            output int strict);
    int count = 0;
    strict = 0;
    for (int k = m * NUM_ID; k < (m + 1) * NUM_ID; k++) begin
      for (int j = 0; j < wr_pend[k].size() + rd_pend[k].size(); j++) begin
        txn_t t;
        bit   is_wr;
        is_wr = j < wr_pend[k].size();
        t = is_wr ? wr_pend[k][j] : rd_pend[k][j-wr_pend[k].size()];
        if (!t.accepted || t.is_fixed || longint'(t.accept_cycle) >= flush_at) continue;
        if (longint'(t.accept_cycle) >= cut_at && !(!is_wr && j == wr_pend[k].size() &&
                                                      rd_beat[k] > 0)) begin
          t.all_slverr = 1'b1;
          t.may_fail   = 1'b0;
          strict++;
        end else begin
          t.may_fail = 1'b1;
        end
        if (is_wr) wr_pend[k][j] = t;
        else rd_pend[k][j-wr_pend[k].size()] = t;
        count++;
      end
    end
    return count;
  endfunction

  // Count the requests a port took before a cycle and has not answered, and list them if asked
  function automatic int taken_before(int m, longint limit, bit show = 1'b0);
    int   count = 0;
    txn_t t;
    for (int k = m * NUM_ID; k < (m + 1) * NUM_ID; k++) begin
      for (int j = 0; j < wr_pend[k].size() + rd_pend[k].size(); j++) begin
        t = (j < wr_pend[k].size()) ? wr_pend[k][j] : rd_pend[k][j-wr_pend[k].size()];
        if (t.accepted && longint'(t.accept_cycle) < limit) begin
          count++;
          if (show)
            $display(
                "master %0d: %s %0d (ID %0d class %0d addr %h len %0d) taken at cycle %0d, %0d read beats returned",
                m,
                t.is_write ? "write" : "read",
                t.serial,
                t.id,
                t.qos[3:2],
                t.addr,
                t.len,
                t.accept_cycle,
                t.is_write ? 0 : rd_beat[k]
            );
        end
      end
    end
    return count;
  endfunction

  // Let every request a port has taken end with OKAY or SLVERR, unless it must end with SLVERR
  function automatic int allow_reset_outcome(int m);
    int count = 0;
    for (int k = m * NUM_ID; k < (m + 1) * NUM_ID; k++) begin
      for (int j = 0; j < wr_pend[k].size(); j++)
      if (wr_pend[k][j].accepted && !wr_pend[k][j].end_slverr) begin
        wr_pend[k][j].may_fail = 1'b1;
        count++;
      end
      for (int j = 0; j < rd_pend[k].size(); j++)
      if (rd_pend[k][j].accepted && !rd_pend[k][j].end_slverr) begin
        rd_pend[k][j].may_fail = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  // Drop every request of a requester that is reset with its port
  function automatic int abandon(int m);
    int count = 0;
    for (int k = m * NUM_ID; k < (m + 1) * NUM_ID; k++) begin
      for (int j = 0; j < wr_pend[k].size(); j++) mark_unknown(m, wr_pend[k][j]);
      count += wr_pend[k].size() + rd_pend[k].size();
      wr_pend[k].delete();
      rd_pend[k].delete();
      rd_beat[k] = 0;
    end
    for (int l = 0; l < NUM_LINES; l++) line_busy[m*NUM_LINES+l] = 1'b0;
    outstanding[m] = 0;
    abandoned += count;
    return count;
  endfunction

  // Check a write response against the oldest write of its ID
  function automatic void check_b(int m, bit [5:0] id, bit [1:0] resp);
    int   k;
    txn_t t;
    k = m * NUM_ID + int'(id);
    if (wr_pend[k].size() == 0) begin
      fail($sformatf("master %0d: B with ID %0d and no write outstanding", m, id));
      return;
    end
    t = wr_pend[k].pop_front();
    if (t.may_fail && !t.is_fixed && (resp == RESP_OKAY || resp == RESP_SLVERR)) begin
      if (resp == RESP_SLVERR) begin
        mark_unknown(m, t);
        reset_slverr++;
      end else begin
        reset_okay++;
      end
    end else if (t.end_slverr || t.all_slverr) begin
      if (resp != RESP_SLVERR)
        fail($sformatf(
             "master %0d: write %0d (ID %0d addr %h) BRESP %0d after a link failure, expected SLVERR",
             m,
             t.serial,
             id,
             t.addr,
             resp
             ));
      mark_unknown(m, t);
      link_slverr++;
    end else if (resp != t.exp_resp)
      fail($sformatf(
           "master %0d: write %0d (ID %0d addr %h burst %0d) BRESP %0d, expected %0d",
           m,
           t.serial,
           id,
           t.addr,
           t.burst,
           resp,
           t.exp_resp
           ));
    retire(m, t);
  endfunction

  // Count the bytes of one read beat that differ from the peer's expected memory
  function automatic int beat_errors(int m, txn_t t, int n, bit [511:0] data);
    bit [ 47:0] a;
    bit [ 63:0] mask;
    bit [511:0] exp;
    int         bad = 0;
    a    = beat_addr(t.addr, t.len, t.size, t.burst, n);
    mask = lane_mask(a, t.size) & ~unknown_bytes(peer(m / NUM_PORT), a);
    exp  = t.is_fixed ? '0 : exp_line(peer(m / NUM_PORT), a);
    for (int b = 0; b < 64; b++) if (mask[b] && data[8*b+:8] != exp[8*b+:8]) bad++;
    return bad;
  endfunction

  // Check one read beat against the peer's expected memory
  function automatic void check_r(int m, bit [5:0] id, bit [511:0] data, bit [1:0] resp, bit last);
    int k, n, bad;
    bit          lenient;
    txn_t        t;
    bit   [47:0] a;
    k = m * NUM_ID + int'(id);
    if (rd_pend[k].size() == 0) begin
      fail($sformatf("master %0d: R with ID %0d and no read outstanding", m, id));
      return;
    end
    t = rd_pend[k][0];
    n = rd_beat[k];
    lenient = t.may_fail && !t.is_fixed && (resp == RESP_OKAY || resp == RESP_SLVERR);
    if (lenient && n == int'(t.len)) begin
      if (resp == RESP_SLVERR) reset_slverr++;
      else reset_okay++;
    end
    if (t.all_slverr) begin
      if (resp != RESP_SLVERR)
        fail($sformatf(
             "master %0d: read %0d (ID %0d addr %h) beat %0d RRESP %0d, expected SLVERR: its request was taken after the channel stopped carrying its responses",
             m,
             t.serial,
             id,
             t.addr,
             n,
             resp
             ));
      if (n == int'(t.len)) link_slverr++;
    end else if (t.end_slverr) begin
      if ((n == int'(t.len)) ? (resp != RESP_SLVERR) : (resp != RESP_OKAY && resp != RESP_SLVERR))
        fail($sformatf(
             "master %0d: read %0d (ID %0d addr %h) beat %0d RRESP %0d after a link failure, expected SLVERR on the last beat",
             m,
             t.serial,
             id,
             t.addr,
             n,
             resp
             ));
      if (n == int'(t.len)) link_slverr++;
    end else if (!lenient && resp != t.exp_resp)
      fail($sformatf(
           "master %0d: read %0d (ID %0d addr %h) beat %0d RRESP %0d, expected %0d",
           m,
           t.serial,
           id,
           t.addr,
           n,
           resp,
           t.exp_resp
           ));
    if (last != (n == int'(t.len)))
      fail($sformatf(
           "master %0d: read %0d (ID %0d addr %h len %0d) RLAST %0d on beat %0d",
           m,
           t.serial,
           id,
           t.addr,
           t.len,
           last,
           n
           ));
    a = beat_addr(t.addr, t.len, t.size, t.burst, n);
    if ((lenient || t.end_slverr || t.all_slverr) && resp == RESP_SLVERR) bad = 0;

    // Leave the data of an HBM error response unchecked, which no rule defines
    else if (!t.is_fixed && t.exp_resp != RESP_OKAY) bad = 0;
    else bad = beat_errors(m, t, n, data);
    if (bad != 0) begin
      fail($sformatf(
           "master %0d: read %0d (ID %0d addr %h) beat %0d at %h: %0d bytes differ",
           m,
           t.serial,
           id,
           t.addr,
           n,
           a,
           bad
           ));

      // Name a later read of the ID whose data this burst carries
      if (n == 0)
        for (int j = 1; j < rd_pend[k].size(); j++)
        if (!rd_pend[k][j].is_fixed && beat_errors(m, rd_pend[k][j], 0, data) == 0) begin
          fail($sformatf(
               "master %0d: the R burst for read %0d came before read %0d of the same ID %0d",
               m,
               rd_pend[k][j].serial,
               t.serial,
               id
               ));
          break;
        end
    end
    if (last || n == int'(t.len)) begin
      void'(rd_pend[k].pop_front());
      rd_beat[k] = 0;
      retire(m, t);
    end else begin
      rd_beat[k] = n + 1;
    end
  endfunction

  function automatic int total_outstanding();
    int sum = 0;
    for (int m = 0; m < NUM_MASTER; m++) sum += outstanding[m];
    return sum;
  endfunction

  // CRC-32 as zlib computes it, over a flit with its CRC bytes zero
  bit [31:0] crc_table[256];
  bit crc_table_ready = 1'b0;

  function automatic void crc_init();
    bit [31:0] c;
    for (int i = 0; i < 256; i++) begin
      c = 32'(i);
      for (int j = 0; j < 8; j++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : (c >> 1);
      crc_table[i] = c;
    end
    crc_table_ready = 1'b1;
  endfunction

  function automatic bit [31:0] flit_crc(bit [2047:0] flit);
    bit [31:0] c;
    bit [ 7:0] b;
    if (!crc_table_ready) crc_init();
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 256; i++) begin
      b = (i >= 12 && i < 16) ? 8'h00 : flit[8*i+:8];
      c = crc_table[(c^32'(b))&32'hFF] ^ (c >> 8);
    end
    return c ^ 32'hFFFF_FFFF;
  endfunction

endpackage
