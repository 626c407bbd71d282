// Outbound bridge unit testbench

module tb_axi_out;

  localparam int NPORT = 4;
  localparam int BURSTS = 160;
  localparam int WATCHDOG = 200000;
  // The write stream is long enough to reuse every write tag
  localparam int STREAM_WR = 1100;
  localparam int STREAM_RD = 64;
  localparam int TAIL = 8;
  localparam int LINK_PAIRS = 192;
  localparam int LINK_SPAN = 48;
  localparam int MIX = 64;
  localparam int ORDER_GROUPS = 8;
  localparam int ORDER_LEN = 8;
  localparam logic [5:0] ORDER_ID = 6'd9;
  localparam int AFTER_RESET = 40;
  localparam logic [47:0] RD_BASE = 48'h0000_1000_0000;
  localparam logic [47:0] WR_BASE = 48'h0000_2000_0000;
  localparam logic [47:0] ORDER_ADDR = WR_BASE + 48'h8_0000;
  localparam logic [7:0] DIE_ID = 8'h5A;
  localparam logic [31:0] PORT_WEIGHT = 32'h04_02_00_07;

  // Piece of a burst as the bridge must send it
  typedef struct packed {
    logic is_write;
    logic fixed;
    logic [1:0] port;
    logic [5:0] id;
    logic [1:0] cls;
    logic [7:0] user;
    logic [47:0] addr;
    logic [4:0] len;
    logic partial;
    logic [255:0] strb;
    logic [2047:0] data;
  } piece_t;

  typedef struct packed {
    logic [47:0] addr;
    logic [5:0]  lo;
    logic [5:0]  hi;
    logic [31:0] piece;
  } beat_t;

  typedef struct packed {
    logic [5:0] id;
    logic fixed;
    logic [31:0] first_beat;
    logic [31:0] nbeats;
    logic [31:0] first_piece;
    logic [31:0] npieces;
  } burst_t;

  typedef struct packed {
    logic [5:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  qos;
    logic [7:0]  user;
  } req_t;

  typedef struct packed {
    logic [511:0] data;
    logic [63:0] strb;
    logic last;
  } wbeat_t;

  typedef struct packed {
    logic [31:0] due;
    logic [31:0] piece;
    logic [9:0] tag;
    logic [1:0] resp;
    logic pool;
  } rsp_t;

  typedef struct packed {
    logic pool;
    logic [4:0] total;
    logic [31:0] piece;
  } free_t;

  logic clk;
  logic rst_n;
  logic lc_up;
  logic lc_flush;

  logic [3:0] s_axi_awvalid;
  logic [3:0] s_axi_awready;
  logic [23:0] s_axi_awid;
  logic [191:0] s_axi_awaddr;
  logic [31:0] s_axi_awlen;
  logic [11:0] s_axi_awsize;
  logic [7:0] s_axi_awburst;
  logic [15:0] s_axi_awqos;
  logic [31:0] s_axi_awuser;
  logic [3:0] s_axi_wvalid;
  logic [3:0] s_axi_wready;
  logic [2047:0] s_axi_wdata;
  logic [255:0] s_axi_wstrb;
  logic [3:0] s_axi_wlast;
  logic [3:0] s_axi_bvalid;
  logic [3:0] s_axi_bready;
  logic [23:0] s_axi_bid;
  logic [7:0] s_axi_bresp;
  logic [3:0] s_axi_arvalid;
  logic [3:0] s_axi_arready;
  logic [23:0] s_axi_arid;
  logic [191:0] s_axi_araddr;
  logic [31:0] s_axi_arlen;
  logic [11:0] s_axi_arsize;
  logic [7:0] s_axi_arburst;
  logic [15:0] s_axi_arqos;
  logic [31:0] s_axi_aruser;
  logic [3:0] s_axi_rvalid;
  logic [3:0] s_axi_rready;
  logic [23:0] s_axi_rid;
  logic [2047:0] s_axi_rdata;
  logic [7:0] s_axi_rresp;
  logic [3:0] s_axi_rlast;
  logic [15:0] ob_src_valid;
  logic [15:0] ob_src_ready;
  logic [16383:0] ob_src_row;
  logic [63:0] ob_src_nslots;
  logic [15:0] ob_src_eom;
  logic [7:0] rb_vc_avail;
  logic cn_req_valid;
  logic [2:0] cn_req_vc;
  logic cn_req_ready;
  logic rb_rsp_valid;
  logic [2:0] rb_rsp_vc;
  logic [1023:0] rb_rsp_row;
  logic [2:0] rb_rsp_first;
  logic [3:0] rb_rsp_count;
  logic cn_free_valid;
  logic [2:0] cn_free_vc;
  logic cn_free_pool;
  logic [4:0] cn_free_cnt;

  // Port weights, rewritten every 600 cycles with +weight_churn. Each port keeps the
  // values it has held and the cycles from which they were in force.
  localparam int CHURN_PERIOD = 600;
  logic [31:0] port_weight = PORT_WEIGHT;
  bit weight_churn;
  int unsigned weight_writes = 0;
  int unsigned weight_spans = 0;
  logic [7:0] weight_val[NPORT][$];
  longint weight_from[NPORT][$];

  tbl_axi_out u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_up          (lc_up),
      .lc_flush       (lc_flush),
      .cfg_die_id     (DIE_ID),
      .cfg_port_weight(port_weight),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awqos    (s_axi_awqos),
      .s_axi_awuser   (s_axi_awuser),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arqos    (s_axi_arqos),
      .s_axi_aruser   (s_axi_aruser),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .ob_src_valid   (ob_src_valid),
      .ob_src_ready   (ob_src_ready),
      .ob_src_row     (ob_src_row),
      .ob_src_nslots  (ob_src_nslots),
      .ob_src_eom     (ob_src_eom),
      .rb_vc_avail    (rb_vc_avail),
      .cn_req_valid   (cn_req_valid),
      .cn_req_vc      (cn_req_vc),
      .cn_req_ready   (cn_req_ready),
      .rb_rsp_valid   (rb_rsp_valid),
      .rb_rsp_vc      (rb_rsp_vc),
      .rb_rsp_row     (rb_rsp_row),
      .rb_rsp_first   (rb_rsp_first),
      .rb_rsp_count   (rb_rsp_count),
      .cn_free_valid  (cn_free_valid),
      .cn_free_vc     (cn_free_vc),
      .cn_free_pool   (cn_free_pool),
      .cn_free_cnt    (cn_free_cnt)
  );

  // Scoreboard state
  piece_t pieces[$];
  logic [1:0] piece_resp[$];
  bit piece_sent[$];
  bit piece_freed[$];
  bit piece_seen[$];
  bit piece_alt[$];
  int vc_pend_end[4][$];
  int vc_stream_end[4][$];
  int st1_ends[$];
  int out_ends[$];
  beat_t beats[$];
  int unsigned piece_tag[int unsigned];

  int unsigned rd_send[NPORT][$];
  int unsigned wr_send[NPORT][$];
  burst_t r_exp[NPORT][64][$];
  int unsigned r_beat[NPORT][64];
  burst_t b_exp[NPORT][64][$];
  req_t ar_todo[NPORT][$];
  req_t aw_todo[NPORT][$];
  wbeat_t w_todo[NPORT][$];
  int unsigned rd_made[NPORT];
  int unsigned wr_made[NPORT];

  int unsigned rd_tag_piece[NPORT][256];
  bit rd_tag_busy[NPORT][256];
  bit wr_tag_busy[NPORT][1024];

  logic [127:0] asm_slots[16][$];
  int unsigned asm_piece[16];
  bit asm_open[16];

  // Write class model
  int unsigned wr_unans[NPORT][64];
  logic [1:0] wr_class[NPORT][64];
  int unsigned aw_open[NPORT][64];
  int unsigned aw_first[NPORT][$];
  int unsigned piece_burst[$];
  bit burst_idle[int unsigned];
  int unsigned class_exact;
  int unsigned class_either;
  int unsigned order_moved;
  bit order_wait[4];

  rsp_t rsp_wait[$];
  logic [127:0] vc_pend[4][$];
  logic [127:0] vc_stream[4][$];
  int unsigned vc_pos[4];
  free_t free_exp[4][2][$];
  int unsigned free_left[4][2];

  logic st1_valid;
  logic [2:0] st1_vc;
  logic [1023:0] st1_row;
  logic [2:0] st1_first;
  logic [3:0] st1_count;

  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned bursts_done;
  int unsigned bursts_total;
  int unsigned flush_at;
  int unsigned up_at;
  int unsigned stall_from;
  int unsigned stall_to;
  int unsigned hold_from;
  int unsigned reset_at;
  int unsigned hold_to;
  int unsigned held_port_reads;
  int unsigned held_port_writes;
  int unsigned held_end;
  int unsigned stalled_port_answers;
  bit mix_on;
  bit order_on;
  int unsigned order_made;
  int unsigned order_done;
  int unsigned order_last;
  int unsigned order_held;
  int unsigned order_fresh;
  logic [31:0] order_due[4];
  int unsigned mix_made[2];
  int unsigned mix_rows[2];
  int unsigned mix_first[2];
  int unsigned mix_last[2];
  bit gen_on;
  bit stream_on;
  bit tail_on;
  int unsigned tail_made;
  bit link_on;
  bit link_second;
  int unsigned link_pair;
  int unsigned link_second_at;
  int unsigned link_writes_before;
  int unsigned link_reads_before;
  int unsigned stream_made;
  int unsigned drain_rows;
  int unsigned drain_cycles;
  int unsigned end_at;
  int unsigned busy_rows;
  int unsigned busy_cycles;
  int unsigned rows_served;
  int unsigned rows_multi;
  int unsigned parse_splits;
  int unsigned vc_msg_left[4];
  bit drain_strict;
  int unsigned stream_rows[2];
  int unsigned stream_first[2];
  int unsigned stream_last[2];

  // Read-only pattern behind the remote reads
  function automatic logic [7:0] pattern(input logic [47:0] addr);
    logic [31:0] x;
    x = addr[31:0] * 32'h9E37_79B1;
    return x[31:24] ^ x[15:8] ^ addr[7:0];
  endfunction

  function automatic int unsigned urand(input int unsigned n);
    return $urandom % n;
  endfunction

  // Split a burst into pieces of one 256 B block and contiguous addresses
  function automatic void plan_burst(input int p, input bit is_write, input req_t rq,
                                     ref wbeat_t wb[$]);
    int unsigned nbytes;
    int unsigned total;
    logic [47:0] aligned;
    logic [47:0] wrap_lo;
    logic [47:0] a;
    logic [47:0] prev;
    logic [47:0] lo_addr;
    logic [47:0] hi_addr;
    piece_t pc;
    beat_t bt;
    burst_t br;
    int unsigned first_piece;
    bit fixed;
    bit full_lanes;

    nbytes = 1 << rq.size;
    total = nbytes * (rq.len + 1);
    aligned = (rq.addr / nbytes) * nbytes;
    wrap_lo = (rq.addr / total) * total;
    fixed = (rq.burst == 2'd0);
    first_piece = pieces.size();
    br.id = rq.id;
    br.fixed = fixed;
    br.first_beat = beats.size();
    br.nbeats = rq.len + 1;
    br.first_piece = first_piece;

    pc = '0;
    pc.is_write = is_write;
    pc.fixed = fixed;
    pc.port = 2'(p);
    pc.id = rq.id;
    pc.cls = rq.qos[3:2];
    pc.user = rq.user;
    prev = '0;
    lo_addr = '0;
    hi_addr = '0;

    for (int i = 0; i <= rq.len; i++) begin
      logic [47:0] beat_aligned;
      int unsigned lane_lo;
      int unsigned lane_hi;
      bit new_piece;
      if (fixed) a = rq.addr;
      else if (rq.burst == 2'd1) a = (i == 0) ? rq.addr : aligned + i * nbytes;
      else begin
        a = rq.addr + i * nbytes;
        if (a >= wrap_lo + total) a = a - total;
      end
      beat_aligned = (a / nbytes) * nbytes;
      lane_lo = a % 64;
      lane_hi = (beat_aligned + nbytes - 1) % 64;

      new_piece = (i == 0) || (!fixed && ((a >> 8) != (prev >> 8) || beat_aligned != prev + nbytes));
      if (new_piece && i != 0 && !fixed) begin
        pc.addr = (lo_addr >> 4) << 4;
        pc.len  = 5'((hi_addr >> 4) - (lo_addr >> 4) + 1);
        pieces.push_back(pc);
        pc.strb = '0;
        pc.data = '0;
      end
      if (new_piece && !fixed) lo_addr = a;
      hi_addr = beat_aligned + nbytes - 1;
      prev = beat_aligned;

      bt.addr = a;
      bt.lo = 6'(lane_lo);
      bt.hi = 6'(lane_hi);
      bt.piece = pieces.size();
      beats.push_back(bt);

      if (is_write) begin
        wbeat_t w;
        w.data = {
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        };
        w.strb = '0;
        full_lanes = stream_on || (urand(10) < 7);
        for (int b = 0; b < 64; b++) begin
          if (b >= lane_lo && b <= lane_hi) w.strb[b] = full_lanes || (urand(4) != 0);
        end
        if (!stream_on && urand(4) == 0) w.strb = w.strb | (64'(urand(1 << 16)) << urand(48));
        // Drive unknown data on the byte lanes whose strobe is clear
        for (int b = 0; b < 64; b++) begin
          if (!w.strb[b]) w.data[8*b+:8] = 8'bx;
        end
        w.last = (i == rq.len);
        wb.push_back(w);
        if (!fixed) begin
          for (int b = 0; b < 64; b++) begin
            if (w.strb[b] && b >= lane_lo && b <= lane_hi) begin
              int unsigned off;
              off = ((a & ~48'd63) + b) % 256;
              pc.strb[off] = 1'b1;
              pc.data[8*off+:8] = w.data[8*b+:8];
            end
          end
        end
      end
    end

    if (fixed) begin
      pc.addr = rq.addr;
      pc.len  = 0;
    end else begin
      pc.addr = (lo_addr >> 4) << 4;
      pc.len  = 5'((hi_addr >> 4) - (lo_addr >> 4) + 1);
    end
    pieces.push_back(pc);
    br.npieces = pieces.size() - first_piece;

    for (int k = first_piece; k < pieces.size(); k++) begin
      piece_t q;
      int unsigned first_slot;
      q = pieces[k];
      first_slot = q.addr[7:4];
      q.partial = 1'b0;
      for (int s = 0; s < q.len; s++) begin
        if (q.strb[16*(first_slot+s)+:16] != 16'hFFFF) q.partial = 1'b1;
      end
      pieces[k] = q;
      piece_resp.push_back(fixed ? 2'd2 : 2'd0);
      piece_sent.push_back(1'b0);
      piece_freed.push_back(1'b0);
      piece_seen.push_back(1'b0);
      piece_alt.push_back(1'b0);
      piece_burst.push_back(first_piece);
      if (!fixed) begin
        if (is_write) wr_send[p].push_back(k);
        else rd_send[p].push_back(k);
      end
    end

    if (is_write) begin
      b_exp[p][rq.id].push_back(br);
      aw_first[p].push_back(first_piece);
    end else r_exp[p][rq.id].push_back(br);
  endfunction

  // Draw a random legal burst
  function automatic req_t make_req(input int p, input bit is_write);
    req_t rq;
    int unsigned kind;
    logic [47:0] base;
    rq.id = 6'(urand(4));
    rq.qos[3:2] = (urand(100) < 85) ? rq.id[1:0] : 2'(urand(4));

    rq.qos[1:0] = 2'(urand(4));
    rq.user = 8'(urand(256));
    rq.size = (urand(10) < 7) ? 3'd6 : 3'(urand(7));
    kind = urand(100);
    base = is_write ? WR_BASE + 48'(p) * 48'h10000 + 48'(urand(16) * 4096) :
        RD_BASE + 48'(urand(256) * 4096);
    if (kind < 6) begin
      rq.burst = 2'd0;
      rq.len   = 8'(urand(4));
      rq.addr  = base + ((48'(urand(4096)) >> rq.size) << rq.size);
    end else if (kind < 20) begin
      int unsigned nb;
      rq.burst = 2'd2;
      nb = 2 << urand(4);
      rq.len = 8'(nb - 1);
      rq.addr = base + ((48'(urand(4096)) >> rq.size) << rq.size);
      if ((48'(nb) << rq.size) > 4096) rq.len = 8'd1;
    end else begin
      int unsigned room;
      int unsigned want;
      rq.burst = 2'd1;
      rq.addr  = base + 48'(urand(4096));
      if (urand(3) != 0) rq.addr = (rq.addr >> rq.size) << rq.size;
      room = (4096 - (rq.addr % 4096)) >> rq.size;
      if (room == 0) room = 1;
      want = (rq.size == 6) ? 1 + urand(8) : 1 + urand(32);
      if (urand(20) == 0) want = 1 + urand(256);
      if (want > room) want = room;
      if (want > 256) want = 256;
      rq.len = 8'(want - 1);
    end
    return rq;
  endfunction

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Rewrite the port weights with random non-zero bytes
  always @(posedge clk) begin
    if (weight_churn && rst_n && cycle % CHURN_PERIOD == CHURN_PERIOD / 2) begin
      logic [31:0] w;
      for (int p = 0; p < NPORT; p++) w[8*p+:8] = 8'(1 + urand(255));
      port_weight <= w;
      weight_writes++;
      for (int p = 0; p < NPORT; p++) begin
        weight_val[p].push_back(w[8*p+:8]);
        weight_from[p].push_back(cycle + 1);
      end
    end
  end

  // Stall every source from eight cycles before a weight write to two after, outside the
  // rate phases, so presented rows wait across the write
  wire churn_stall = weight_churn && !(stream_on || mix_on || link_on) &&
      (cycle % CHURN_PERIOD >= CHURN_PERIOD / 2 - 8) && (cycle % CHURN_PERIOD <= CHURN_PERIOD / 2 + 2);

  // Note the cycle in which each source's row was first presented
  bit [15:0] row_wait_q = '0;
  longint row_first_q[16];
  always @(posedge clk) begin
    for (int s = 0; s < 16; s++) begin
      if (!row_wait_q[s]) row_first_q[s] <= cycle;
      row_wait_q[s] <= rst_n && !lc_flush && ob_src_valid[s] && !ob_src_ready[s];
    end
  end

  // A read header carries the weight of its port as it stood when the row was formed,
  // in the cycle of its first presentation or up to two cycles before
  function automatic bit weight_ok(input int p, input longint first, input logic [7:0] got);
    for (int i = 0; i < weight_val[p].size(); i++) begin
      longint last_at;
      last_at = (i + 1 < weight_val[p].size()) ? weight_from[p][i+1] - 1 : cycle;
      if (weight_val[p][i] == got && weight_from[p][i] <= first && last_at >= first - 2)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Test sequence
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    weight_churn = $test$plusargs("weight_churn");
    for (int p = 0; p < NPORT; p++) begin
      weight_val[p].push_back(PORT_WEIGHT[8*p+:8]);
      weight_from[p].push_back(0);
    end
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    bursts_done = 0;
    bursts_total = 0;
    cycle = 0;
    gen_on = 1'b0;
    stream_on = 1'b0;
    tail_on = 1'b0;
    tail_made = 0;
    link_on = 1'b0;
    link_second = 1'b0;
    link_pair = 0;
    link_second_at = 0;
    link_writes_before = 0;
    link_reads_before = 0;
    stream_made = 0;
    drain_rows = 0;
    drain_cycles = 0;
    end_at = 0;
    busy_rows = 0;
    busy_cycles = 0;
    rows_served = 0;
    rows_multi = 0;
    parse_splits = 0;
    drain_strict = $test$plusargs("drain");
    stream_rows = '{0, 0};
    flush_at = 2000 + urand(300);
    up_at = 60;
    stall_from = 1500;
    stall_to = 3500;
    reset_at = flush_at + 600;
    hold_from = 800;
    hold_to = 2400;
    held_port_reads = 0;
    held_port_writes = 0;
    // Class 0 of port 2 is held until its answers are due or the flush completes them
    held_end = (flush_at < hold_to) ? flush_at : hold_to;
    stalled_port_answers = 0;
    mix_on = 1'b0;
    order_on = 1'b0;
    order_made = 0;
    order_done = 0;
    order_held = 0;
    order_fresh = 0;
    class_exact = 0;
    class_either = 0;
    order_moved = 0;
    order_due = '{0, 0, 0, 0};
    mix_made = '{0, 0};
    mix_rows = '{0, 0};
    // Make a real falling edge, so that reset also acts from a random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    $display("tb_axi_out: seed %0d, %0d bursts per port and direction", seed, BURSTS);

    clear_model();
    preload(0);
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;
    gen_on = 1'b1;
    check_first_edge();

    // Reset again with traffic in flight, then run a shorter second session
    wait (cycle == reset_at);
    @(negedge clk);
    $display("tb_axi_out: cycle %0d, reset with %0d bursts open", cycle,
             bursts_total - bursts_done);
    rst_n = 1'b0;
    clear_model();
    preload(BURSTS - AFTER_RESET);
    up_at = cycle + 60;
    flush_at = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    check_first_edge();
  end

  // Queue a read and a write on every port while in reset
  task automatic preload(input int unsigned made);
    for (int p = 0; p < NPORT; p++) begin
      req_t   rq;
      wbeat_t wb [$];
      rq = make_req(p, 1'b0);
      plan_burst(p, 1'b0, rq, wb);
      ar_todo[p].push_back(rq);
      wb.delete();
      rq = make_req(p, 1'b1);
      plan_burst(p, 1'b1, rq, wb);
      aw_todo[p].push_back(rq);
      foreach (wb[k]) w_todo[p].push_back(wb[k]);
      rd_made[p] = made + 1;
      wr_made[p] = made + 1;
      bursts_total += 2;
    end
  endtask

  // Both must be taken at the first edge after reset
  task automatic check_first_edge();
    @(posedge clk);
    for (int p = 0; p < NPORT; p++) begin
      checks++;
      if (!(s_axi_arvalid[p] && s_axi_arready[p] && s_axi_awvalid[p] && s_axi_awready[p])) begin
        $error("port %0d: request not taken in the first cycle after reset", p);
        errors++;
      end
    end
    $display("tb_axi_out: first requests taken at the first edge after reset");
  endtask

  // A reset drops every transaction in flight
  task automatic clear_model();
    for (int p = 0; p < NPORT; p++) begin
      ar_todo[p].delete();
      aw_todo[p].delete();
      w_todo[p].delete();
      rd_send[p].delete();
      wr_send[p].delete();
      aw_first[p].delete();
      for (int i = 0; i < 64; i++) begin
        r_exp[p][i].delete();
        b_exp[p][i].delete();
        r_beat[p][i]   = 0;
        wr_unans[p][i] = 0;
        aw_open[p][i]  = 0;
      end
      for (int t = 0; t < 256; t++) rd_tag_busy[p][t] = 1'b0;
      for (int t = 0; t < 1024; t++) wr_tag_busy[p][t] = 1'b0;
    end
    st1_ends.delete();
    out_ends.delete();
    bursts_done  = 0;
    bursts_total = 0;
  endtask

  function automatic bit all_made();
    for (int p = 0; p < NPORT; p++) begin
      if (rd_made[p] != BURSTS || wr_made[p] != BURSTS) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Watchdog and end of test
  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
    if (cycle == 2000)
      $display("tb_axi_out: cycle %0d, %0d of %0d bursts done", cycle, bursts_done, bursts_total);
    if (cycle % 10000 == 0 && cycle > 0)
      $display("tb_axi_out: cycle %0d, %0d of %0d bursts done", cycle, bursts_done, bursts_total);
    if (cycle == flush_at) $display("tb_axi_out: cycle %0d, link flush", cycle);
    if (!stream_on && gen_on && cycle > reset_at + 100 && bursts_done == bursts_total &&
        all_made()) begin
      $display("tb_axi_out: cycle %0d, random traffic done, streaming 64 B writes and reads",
               cycle);
      stream_on <= 1'b1;
    end
    if (stream_on && bursts_done == bursts_total && stream_made == STREAM_WR + STREAM_RD) begin
      check_stream();
      check_drain();
      stream_on <= 1'b0;
      mix_on <= 1'b1;
      $display("tb_axi_out: cycle %0d, one ID over four classes, answered newest class first",
               cycle);
    end
    if (mix_on && bursts_done == bursts_total && mix_made[0] + mix_made[1] == 2 * MIX) begin
      check_mix();
      mix_on   <= 1'b0;
      order_on <= 1'b1;
      $display(
          "tb_axi_out: cycle %0d, one ID alternating classes on writes to one address, answered newer class first",
          cycle);
    end
    if (order_on && bursts_done == bursts_total && order_made == ORDER_GROUPS * ORDER_LEN) begin
      check_order();
      order_on <= 1'b0;
      tail_on  <= 1'b1;
      $display("tb_axi_out: cycle %0d, single writes on an idle port with reused tags", cycle);
    end
    if (tail_on && bursts_done == bursts_total && tail_made == TAIL) begin
      tail_on <= 1'b0;
      link_on <= 1'b1;
      link_writes_before <= u_dut.g_port[0].u_port.u_wtrk.u_order.u_order_chk.pops_at_link;
      link_reads_before <= u_dut.g_port[1].u_port.u_rtrk.u_order.u_order_chk.pops_at_link;
      $display("tb_axi_out: cycle %0d, pairs of single pieces on one ID, %0d to %0d cycles apart",
               cycle, 0, LINK_SPAN - 1);
    end
    // Let the last frees drain before the final checks
    if (link_on && bursts_done == bursts_total && link_pair == LINK_PAIRS && end_at == 0) begin
      end_at <= cycle + 20;
    end
    if (end_at != 0 && cycle == end_at) begin
      check_link();
      check_isolation();
      check_all_freed();
      finish_test();
    end
    if (cycle == WATCHDOG) begin
      $error("watchdog: %0d of %0d bursts done after %0d cycles", bursts_done, bursts_total, cycle);
      errors++;
      finish_test();
    end
  end

  // Full 64 B writes on port 0 and 64 B reads on port 1 must each leave at one row per cycle
  task automatic check_stream();
    for (int d = 0; d < 2; d++) begin
      real rate;
      rate = real'(stream_rows[d]) / real'(stream_last[d] - stream_first[d] + 1);
      $display("tb_axi_out: %s stream: %0d rows in %0d cycles", d ? "read" : "write",
               stream_rows[d], stream_last[d] - stream_first[d] + 1);
      checks++;
      if (stream_rows[d] != (d ? STREAM_RD : STREAM_WR) || rate < 0.95) begin
        $error("%s stream: %0d rows at %0.2f rows per cycle, expected %0d at one per cycle",
               d ? "read" : "write", stream_rows[d], rate, d ? STREAM_RD : STREAM_WR);
        errors++;
      end
    end
  endtask

  // Streamed request of the directed phase
  function automatic req_t stream_req(input int p, input int n);
    req_t rq;
    rq.id = 6'd7;
    rq.qos = 4'b0100;
    rq.user = 8'h11;
    rq.size = 3'd6;
    rq.burst = 2'd1;
    rq.len = 8'd0;
    rq.addr = (p == 0 ? WR_BASE : RD_BASE) + 48'(n) * 48'd64;
    return rq;
  endfunction

  // Queue a 64 B write on port 0 and a 64 B read on port 1, both on the stream ID
  task automatic make_link_pair(input int n);
    req_t   rq;
    wbeat_t wb [$];
    rq = stream_req(0, STREAM_WR + TAIL + n);
    plan_burst(0, 1'b1, rq, wb);
    aw_todo[0].push_back(rq);
    foreach (wb[k]) w_todo[0].push_back(wb[k]);
    rq = stream_req(1, STREAM_RD + n);
    wb.delete();
    plan_burst(1, 1'b0, rq, wb);
    ar_todo[1].push_back(rq);
    bursts_total += 2;
  endtask

  // Both trackers must have popped a piece in the cycle its next piece was linked
  task automatic check_link();
    int unsigned writes;
    int unsigned reads;
    writes = u_dut.g_port[0].u_port.u_wtrk.u_order.u_order_chk.pops_at_link - link_writes_before;
    reads  = u_dut.g_port[1].u_port.u_rtrk.u_order.u_order_chk.pops_at_link - link_reads_before;
    $display(
        "tb_axi_out: link phase: %0d write and %0d read pieces left the ready queue as the next was linked (%0d and %0d before it)",
        writes, reads, link_writes_before, link_reads_before);
    checks++;
    if (writes == 0 || reads == 0) begin
      $error("link phase: a tracker never popped a piece in the cycle its next piece was linked");
      errors++;
    end
  endtask

  // Rows must drain at one per cycle while answers wait; checked only with +drain
  task automatic check_drain();
    real rate;
    real busy_rate;
    rate = (drain_cycles == 0) ? 0.0 : real'(drain_rows) / real'(drain_cycles);
    busy_rate = (busy_cycles == 0) ? 0.0 : real'(busy_rows) / real'(busy_cycles);
    $display("tb_axi_out: %0d response rows served, %0d with three or more message starts",
             rows_served, rows_multi);
    $display("tb_axi_out: %0d parse passes split where two answers write one bank", parse_splits);
    $display(
        "tb_axi_out: stream phase drained %0d rows in %0d cycles with rows waiting (%0.3f per cycle, target 1)",
        drain_rows, drain_cycles, rate);
    $display(
        "tb_axi_out: random phase drained %0d rows in %0d ready cycles with rows waiting (%0.3f per cycle, target 1)",
        busy_rows, busy_cycles, busy_rate);
    if (drain_strict) begin
      checks++;
      if (drain_cycles == 0 || rate < 0.95) begin
        $error("stream phase: response rows drain at %0.3f per cycle, expected one per cycle",
               rate);
        errors++;
      end
      checks++;
      if (busy_cycles == 0 || busy_rate < 0.95) begin
        $error("random phase: response rows drain at %0.3f per cycle, expected one per cycle",
               busy_rate);
        errors++;
      end
      checks++;
      if (rows_multi == 0) begin
        $error("no response row had three or more message starts");
        errors++;
      end
    end
  endtask

  // Requests of one ID that change class must leave at the rate the packer takes them
  task automatic check_mix();
    for (int d = 0; d < 2; d++) begin
      int unsigned span;
      span = mix_last[d] - mix_first[d] + 1;
      $display("tb_axi_out: class-changing %s requests of one ID: %0d rows in %0d cycles",
               d ? "read" : "write", mix_rows[d], span);
      checks++;
      if (mix_rows[d] != MIX || span > 2 * MIX) begin
        $error("class-changing %s requests: %0d rows in %0d cycles, expected %0d in at most %0d",
               d ? "read" : "write", mix_rows[d], span, MIX, 2 * MIX);
        errors++;
      end
    end
  endtask

  // Directed request of one ID that changes class every time
  function automatic req_t mix_req(input int p, input int n);
    req_t rq;
    rq.id = 6'd5;
    rq.qos = {2'(n % 4), 2'b00};
    rq.user = 8'h22;
    rq.size = 3'd6;
    rq.burst = 2'd1;
    rq.len = (p == 0) ? 8'd0 : 8'd1;
    rq.addr = (p == 0) ? WR_BASE + 48'h8000 + 48'(n) * 48'd64 : RD_BASE + 48'h8000 + 48'(n) * 48'd128;
    return rq;
  endfunction

  // Directed write of the order phase; the class alternates within each group
  function automatic req_t order_req(input int n);
    req_t rq;
    int unsigned group;
    group = n / ORDER_LEN;
    rq.id = ORDER_ID;
    rq.qos = {(n % 2 == 0) ? 2'(group % 4) : 2'(3 - group % 4), 2'b00};
    rq.user = 8'h33;
    rq.size = 3'd6;
    rq.burst = 2'd1;
    rq.len = 8'd0;
    rq.addr = ORDER_ADDR;
    return rq;
  endfunction

  // Every write of the order phase must reach the remote memory in request order
  task automatic check_order();
    $display(
        "tb_axi_out: order phase: %0d writes of ID %0d to one address, %0d performed, %0d groups started on the QoS class, %0d writes kept on the open class (%0d against their QoS)",
        order_made, ORDER_ID, order_done, order_fresh, order_held, order_moved);
    checks++;
    if (order_done != ORDER_GROUPS * ORDER_LEN) begin
      $error("order phase: %0d of %0d writes performed", order_done, ORDER_GROUPS * ORDER_LEN);
      errors++;
    end
    checks++;
    if (order_fresh != ORDER_GROUPS || order_held != ORDER_GROUPS * (ORDER_LEN - 1) ||
        order_moved != ORDER_GROUPS * ORDER_LEN / 2) begin
      $error(
          "order phase: %0d group starts with the ID idle and %0d writes with writes open (%0d against QoS), expected %0d, %0d and %0d",
          order_fresh, order_held, order_moved, ORDER_GROUPS, ORDER_GROUPS * (ORDER_LEN - 1),
          ORDER_GROUPS * ORDER_LEN / 2);
      errors++;
    end
  endtask

  task automatic check_isolation();
    $display(
        "tb_axi_out: port 2 returned %0d read and %0d write bursts of classes 1 to 3 while class 0 was held for %0d cycles",
        held_port_reads, held_port_writes, held_end - hold_from - 200);
    checks++;
    if (held_port_reads == 0 || held_port_writes == 0) begin
      $error("port 2: reads or writes of other classes stopped while class 0 was held");
      errors++;
    end
    $display("tb_axi_out: port 3 took %0d read answers into its slots while RREADY was low",
             stalled_port_answers);
    checks++;
    if (stalled_port_answers == 0) begin
      $error("port 3: no read answer left the receive buffer while RREADY was low");
      errors++;
    end
  endtask

  task automatic finish_test();
    int unsigned n_partial;
    int unsigned n_multi;
    int unsigned n_fixed;
    int unsigned n_err;
    int unsigned at_drain;
    int unsigned kept_picks;
    n_partial = 0;
    n_multi = 0;
    n_fixed = 0;
    n_err = 0;
    foreach (pieces[k]) begin
      if (pieces[k].is_write && pieces[k].partial) n_partial++;
      if (pieces[k].is_write && pieces[k].len > 3) n_multi++;
      if (pieces[k].fixed) n_fixed++;
      if (piece_resp[k] != 2'd0 && !pieces[k].fixed) n_err++;
    end
    $display(
        "tb_axi_out: %0d pieces: %0d partial writes, %0d writes over 3 slots, %0d FIXED, %0d answered with an error",
        pieces.size(), n_partial, n_multi, n_fixed, n_err);
    for (int p = 0; p < NPORT; p++) begin
      for (int i = 0; i < 64; i++) begin
        checks++;
        if (r_exp[p][i].size() != 0 || b_exp[p][i].size() != 0) begin
          $error("port %0d ID %0d: %0d reads and %0d writes never answered", p, i,
                 r_exp[p][i].size(), b_exp[p][i].size());
          errors++;
        end
      end
    end
    at_drain = u_dut.g_port[0].u_port.u_port_chk.sends_at_drain +
        u_dut.g_port[1].u_port.u_port_chk.sends_at_drain +
        u_dut.g_port[2].u_port.u_port_chk.sends_at_drain +
        u_dut.g_port[3].u_port.u_port_chk.sends_at_drain;
    $display(
        "tb_axi_out: write classes: %0d checked exactly, %0d while the ID drained, %0d sends in the cycle their ID drained",
        class_exact, class_either, at_drain);
    kept_picks = u_dut.u_rsp.u_scan.u_scan_chk.kept_picks;
    $display(
        "tb_axi_out: %0d requests picked after a cycle with no request and two or more VCs available",
        kept_picks);
    checks++;
    if (kept_picks == 0) begin
      $error("response scan: no request was picked after a cycle with no request");
      errors++;
    end
    if (weight_churn) begin
      $display("tb_axi_out: %0d port weight writes, %0d read headers waited across one",
               weight_writes, weight_spans);
      checks++;
      if (weight_spans == 0) begin
        $error("no read header waited across a port weight write");
        errors++;
      end
    end
    $display("tb_axi_out: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  endtask

  // AXI managers; valid is masked in reset and the first requests are loaded then
  logic [3:0] ar_valid_q;
  logic [3:0] aw_valid_q;
  logic [3:0] w_valid_q;
  assign s_axi_arvalid = ar_valid_q & {4{rst_n}};
  assign s_axi_awvalid = aw_valid_q & {4{rst_n}};
  assign s_axi_wvalid  = w_valid_q & {4{rst_n}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= '0;
      s_axi_bready <= '0;
      s_axi_rready <= '0;
      for (int p = 0; p < NPORT; p++) begin
        ar_valid_q[p] <= (ar_todo[p].size() > 0);
        aw_valid_q[p] <= (aw_todo[p].size() > 0);
        if (ar_todo[p].size() > 0) begin
          s_axi_arid[6*p+:6] <= ar_todo[p][0].id;
          s_axi_araddr[48*p+:48] <= ar_todo[p][0].addr;
          s_axi_arlen[8*p+:8] <= ar_todo[p][0].len;
          s_axi_arsize[3*p+:3] <= ar_todo[p][0].size;
          s_axi_arburst[2*p+:2] <= ar_todo[p][0].burst;
          s_axi_arqos[4*p+:4] <= ar_todo[p][0].qos;
          s_axi_aruser[8*p+:8] <= ar_todo[p][0].user;
        end
        if (aw_todo[p].size() > 0) begin
          s_axi_awid[6*p+:6] <= aw_todo[p][0].id;
          s_axi_awaddr[48*p+:48] <= aw_todo[p][0].addr;
          s_axi_awlen[8*p+:8] <= aw_todo[p][0].len;
          s_axi_awsize[3*p+:3] <= aw_todo[p][0].size;
          s_axi_awburst[2*p+:2] <= aw_todo[p][0].burst;
          s_axi_awqos[4*p+:4] <= aw_todo[p][0].qos;
          s_axi_awuser[8*p+:8] <= aw_todo[p][0].user;
        end
      end
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        req_t   rq;
        wbeat_t wb [$];

        // Retire what the bridge took
        if (s_axi_arvalid[p] && s_axi_arready[p]) void'(ar_todo[p].pop_front());
        if (s_axi_awvalid[p] && s_axi_awready[p]) begin
          int unsigned id;
          id = aw_todo[p][0].id;
          burst_idle[aw_first[p].pop_front()] = (aw_open[p][id] == 0);
          aw_open[p][id]++;
          void'(aw_todo[p].pop_front());
        end
        if (s_axi_wvalid[p] && s_axi_wready[p]) void'(w_todo[p].pop_front());

        // Make new bursts
        // Each pair sends one write on port 0 and one read on port 1 while their ID has nothing
        // open, then another of the same ID after a delay that grows with the pair, so that some
        // second piece is linked in the cycle its first piece leaves the ready queue
        if (link_on && p == 0 && link_pair < LINK_PAIRS &&
            (link_second ? cycle >= link_second_at : bursts_done == bursts_total)) begin
          make_link_pair(2 * link_pair + int'(link_second));
          if (link_second) link_pair++;
          else link_second_at = cycle + link_pair % LINK_SPAN;
          link_second = !link_second;
        end
        // Each tail write waits until port 0 has nothing open, so its tag is the oldest
        if (tail_on && p == 0 && tail_made < TAIL && bursts_done == bursts_total &&
            aw_todo[p].size() == 0) begin
          wb.delete();
          rq = stream_req(p, STREAM_WR + tail_made);
          plan_burst(p, 1'b1, rq, wb);
          aw_todo[p].push_back(rq);
          foreach (wb[k]) w_todo[p].push_back(wb[k]);
          tail_made++;
          bursts_total++;
        end
        if (stream_on && p < 2 && stream_made < STREAM_WR + STREAM_RD) begin
          if (p == 1 && ar_todo[p].size() < 4 && rd_made[p] < BURSTS + STREAM_RD) begin
            rq = stream_req(p, rd_made[p] - BURSTS);
            plan_burst(p, 1'b0, rq, wb);
            ar_todo[p].push_back(rq);
            rd_made[p]++;
            stream_made++;
            bursts_total++;
          end
          if (p == 0 && aw_todo[p].size() < 4 && wr_made[p] < BURSTS + STREAM_WR) begin
            wb.delete();
            rq = stream_req(p, wr_made[p] - BURSTS);
            plan_burst(p, 1'b1, rq, wb);
            aw_todo[p].push_back(rq);
            foreach (wb[k]) w_todo[p].push_back(wb[k]);
            wr_made[p]++;
            stream_made++;
            bursts_total++;
          end
        end
        if (mix_on && p < 2 && mix_made[p] < MIX) begin
          if (p == 1 && ar_todo[p].size() < 4) begin
            rq = mix_req(p, mix_made[p]);
            plan_burst(p, 1'b0, rq, wb);
            ar_todo[p].push_back(rq);
            mix_made[p]++;
            bursts_total++;
          end
          if (p == 0 && aw_todo[p].size() < 4) begin
            wb.delete();
            rq = mix_req(p, mix_made[p]);
            plan_burst(p, 1'b1, rq, wb);
            aw_todo[p].push_back(rq);
            foreach (wb[k]) w_todo[p].push_back(wb[k]);
            mix_made[p]++;
            bursts_total++;
          end
        end
        // Start each group of the order phase once every earlier write has its B
        if (order_on && p == 0 && order_made < ORDER_GROUPS * ORDER_LEN && aw_todo[p].size() < 4 &&
            (order_made % ORDER_LEN != 0 || (bursts_done == bursts_total && aw_todo[p].size() == 0)))
        begin
          wb.delete();
          rq = order_req(order_made);
          plan_burst(p, 1'b1, rq, wb);
          aw_todo[p].push_back(rq);
          foreach (wb[k]) w_todo[p].push_back(wb[k]);
          order_made++;
          bursts_total++;
        end
        if (gen_on && rd_made[p] < BURSTS && ar_todo[p].size() < 2 && urand(4) != 0) begin
          rq = make_req(p, 1'b0);
          plan_burst(p, 1'b0, rq, wb);
          ar_todo[p].push_back(rq);
          rd_made[p]++;
          bursts_total++;
        end
        if (gen_on && wr_made[p] < BURSTS && aw_todo[p].size() < 2 && urand(4) != 0) begin
          wb.delete();
          rq = make_req(p, 1'b1);
          plan_burst(p, 1'b1, rq, wb);
          aw_todo[p].push_back(rq);
          foreach (wb[k]) w_todo[p].push_back(wb[k]);
          wr_made[p]++;
          bursts_total++;
        end

        // Drive the channels
        if (ar_todo[p].size() > 0 && (s_axi_arvalid[p] && !s_axi_arready[p] || stream_on || mix_on || link_on || urand(
                4
            ) != 0)) begin
          ar_valid_q[p] <= 1'b1;
          s_axi_arid[6*p+:6] <= ar_todo[p][0].id;
          s_axi_araddr[48*p+:48] <= ar_todo[p][0].addr;
          s_axi_arlen[8*p+:8] <= ar_todo[p][0].len;
          s_axi_arsize[3*p+:3] <= ar_todo[p][0].size;
          s_axi_arburst[2*p+:2] <= ar_todo[p][0].burst;
          s_axi_arqos[4*p+:4] <= ar_todo[p][0].qos;
          s_axi_aruser[8*p+:8] <= ar_todo[p][0].user;
        end else begin
          ar_valid_q[p] <= 1'b0;
        end
        if (aw_todo[p].size() > 0 && (s_axi_awvalid[p] && !s_axi_awready[p] || stream_on || mix_on || order_on || link_on || urand(
                4
            ) != 0)) begin
          aw_valid_q[p] <= 1'b1;
          s_axi_awid[6*p+:6] <= aw_todo[p][0].id;
          s_axi_awaddr[48*p+:48] <= aw_todo[p][0].addr;
          s_axi_awlen[8*p+:8] <= aw_todo[p][0].len;
          s_axi_awsize[3*p+:3] <= aw_todo[p][0].size;
          s_axi_awburst[2*p+:2] <= aw_todo[p][0].burst;
          s_axi_awqos[4*p+:4] <= aw_todo[p][0].qos;
          s_axi_awuser[8*p+:8] <= aw_todo[p][0].user;
        end else begin
          aw_valid_q[p] <= 1'b0;
        end
        if (w_todo[p].size() > 0 && (s_axi_wvalid[p] && !s_axi_wready[p] || stream_on || mix_on || order_on || link_on || urand(
                5
            ) != 0)) begin
          w_valid_q[p] <= 1'b1;
          s_axi_wdata[512*p+:512] <= w_todo[p][0].data;
          s_axi_wstrb[64*p+:64] <= w_todo[p][0].strb;
          s_axi_wlast[p] <= w_todo[p][0].last;
        end else begin
          w_valid_q[p] <= 1'b0;
        end

        // Port 3 holds RREADY low for a while
        if (p == 3 && cycle >= stall_from && cycle < stall_to) s_axi_rready[p] <= 1'b0;
        else s_axi_rready[p] <= stream_on || link_on || (urand(8) != 0);
        s_axi_bready[p] <= stream_on || link_on || (urand(6) != 0);
      end
    end
  end

  // Check R beats and B responses
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        if (s_axi_rvalid[p] && s_axi_rready[p]) check_r(p);
        if (s_axi_bvalid[p] && s_axi_bready[p]) check_b(p);
      end
    end
  end

  task automatic check_r(input int p);
    int unsigned id;
    burst_t br;
    beat_t bt;
    logic [1:0] exp_resp;
    logic [511:0] data;
    id = s_axi_rid[6*p+:6];
    checks++;
    if (r_exp[p][id].size() == 0) begin
      $error("port %0d: R beat for ID %0d with nothing expected", p, id);
      errors++;
      return;
    end
    br = r_exp[p][id][0];
    bt = beats[br.first_beat+r_beat[p][id]];
    exp_resp = br.fixed ? 2'd2 : piece_resp[bt.piece];
    data = s_axi_rdata[512*p+:512];
    if (!br.fixed && piece_alt[bt.piece] && s_axi_rresp[2*p+:2] === 2'd2) exp_resp = 2'd2;
    if (s_axi_rresp[2*p+:2] !== exp_resp) begin
      $error("port %0d ID %0d beat %0d at %h: RRESP %0d, expected %0d", p, id, r_beat[p][id],
             bt.addr, s_axi_rresp[2*p+:2], exp_resp);
      errors++;
    end
    if (s_axi_rlast[p] !== (r_beat[p][id] + 1 == br.nbeats)) begin
      $error("port %0d ID %0d beat %0d: RLAST %0d", p, id, r_beat[p][id], s_axi_rlast[p]);
      errors++;
    end
    if (br.fixed) begin
      if (data !== '0) begin
        $error("port %0d ID %0d: FIXED read beat with nonzero data", p, id);
        errors++;
      end
    end else if (exp_resp == 2'd0) begin
      for (int b = bt.lo; b <= bt.hi; b++) begin
        logic [47:0] byte_addr;
        byte_addr = (bt.addr & ~48'd63) + b;
        if (data[8*b+:8] !== pattern(byte_addr)) begin
          $error("port %0d ID %0d beat %0d: byte %h is %h, expected %h", p, id, r_beat[p][id],
                 byte_addr, data[8*b+:8], pattern(byte_addr));
          errors++;
          break;
        end
      end
    end
    r_beat[p][id]++;
    if (r_beat[p][id] == br.nbeats) begin
      r_beat[p][id] = 0;
      void'(r_exp[p][id].pop_front());
      bursts_done++;
      if (p == 2 && cycle >= hold_from + 200 && cycle < held_end && !br.fixed &&
          pieces[br.first_piece].cls != 2'd0)
        held_port_reads++;
    end
  endtask

  task automatic check_b(input int p);
    int unsigned id;
    burst_t br;
    logic [1:0] worst;
    id = s_axi_bid[6*p+:6];
    checks++;
    if (b_exp[p][id].size() == 0) begin
      $error("port %0d: B for ID %0d with nothing expected", p, id);
      errors++;
      return;
    end
    br = b_exp[p][id].pop_front();
    aw_open[p][id]--;
    worst = 2'd0;
    for (int k = br.first_piece; k < br.first_piece + br.npieces; k++) begin
      if (piece_resp[k] > worst) worst = piece_resp[k];
    end
    if (s_axi_bresp[2*p+:2] !== worst && b_possible(br, s_axi_bresp[2*p+:2])) begin
      worst = s_axi_bresp[2*p+:2];
    end
    if (s_axi_bresp[2*p+:2] !== worst) begin
      $error("port %0d ID %0d: BRESP %0d, expected %0d", p, id, s_axi_bresp[2*p+:2], worst);
      errors++;
    end
    bursts_done++;
    if (p == 2 && cycle >= hold_from + 200 && cycle < held_end && !br.fixed &&
        pieces[br.first_piece].cls != 2'd0)
      held_port_writes++;
  endtask

  // A piece frees its tag in the model once its answer is handed over
  task automatic mark_seen(input int unsigned k);
    piece_t pc;
    piece_seen[k] = 1'b1;
    pc = pieces[k];
    if (pc.is_write) begin
      wr_tag_busy[pc.port][piece_tag[k]] = 1'b0;
      if (wr_unans[pc.port][pc.id] > 0) wr_unans[pc.port][pc.id]--;
    end else rd_tag_busy[pc.port][piece_tag[k]] = 1'b0;
    if (!pc.is_write && pc.port == 3 && cycle >= stall_from && cycle < stall_to)
      stalled_port_answers++;
  endtask

  // A burst's B may take SLVERR from any piece that was open at a flush
  function automatic bit b_possible(input burst_t br, input logic [1:0] got);
    int unsigned alts[$];
    for (int k = br.first_piece; k < br.first_piece + br.npieces; k++) begin
      if (piece_alt[k]) alts.push_back(k);
    end
    if (alts.size() > 8) return 1'b0;
    for (int m = 0; m < (1 << alts.size()); m++) begin
      logic [1:0] worst;
      worst = 2'd0;
      for (int k = br.first_piece; k < br.first_piece + br.npieces; k++) begin
        logic [1:0] r;
        r = piece_resp[k];
        for (int j = 0; j < alts.size(); j++) begin
          if (alts[j] == k && m[j]) r = 2'd2;
        end
        if (r > worst) worst = r;
      end
      if (worst == got) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Link state: up after a while, one flush in mid-traffic
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_up <= 1'b0;
      lc_flush <= 1'b0;
    end else begin
      lc_flush <= (cycle + 1 == flush_at);
      if (cycle + 1 == flush_at) lc_up <= 1'b0;
      else if (cycle + 1 == up_at || cycle + 1 == flush_at + 40) lc_up <= 1'b1;
    end
  end


  // A write goes on the class of its ID's open writes, and on its QoS class once they drain.
  // Between the last answer and the last B either class is right.
  task automatic expect_class(input int p, input int unsigned k, input logic [1:0] got);
    piece_t pc;
    bit order;
    pc = pieces[k];
    order = (pc.addr == ORDER_ADDR);
    checks++;
    if (wr_unans[p][pc.id] > 0) begin
      class_exact++;
      if (order) order_held++;
      if (order && got != pc.cls) order_moved++;
      if (got != wr_class[p][pc.id]) begin
        $error(
            "port %0d ID %0d piece %0d: sent on class %0d while %0d writes on class %0d are open",
            p, pc.id, k, got, wr_unans[p][pc.id], wr_class[p][pc.id]);
        errors++;
      end
    end else if (burst_idle[piece_burst[k]]) begin
      class_exact++;
      if (order && k == piece_burst[k]) order_fresh++;
      if (got != pc.cls) begin
        $error(
            "port %0d ID %0d piece %0d: sent on class %0d with no write of its ID open, expected %0d",
            p, pc.id, k, got, pc.cls);
        errors++;
      end
    end else begin
      class_either++;
      if (got != pc.cls && got != wr_class[p][pc.id]) begin
        $error("port %0d ID %0d piece %0d: sent on class %0d, expected %0d or %0d", p, pc.id, k,
               got, pc.cls, wr_class[p][pc.id]);
        errors++;
      end
    end

    // Keep the class it was sent on, so that its answer comes back on that VC
    pc.cls = got;
    pieces[k] = pc;
    wr_unans[p][pc.id]++;
    wr_class[p][pc.id] = got;
  endtask

  task automatic take_row(input int s);
    int p;
    int n;
    p = s / 4;
    n = ob_src_nslots[4*s+:4];
    if (stream_on && p < 2) begin
      if (stream_rows[p] == 0) stream_first[p] = cycle;
      stream_last[p] = cycle;
      stream_rows[p]++;
    end
    if (!asm_open[s]) begin
      logic [127:0] hdr;
      int unsigned k;
      hdr = ob_src_row[1024*s+:128];
      checks++;
      if (hdr[1:0] == 2'd0) begin
        longint first;
        first = row_wait_q[s] ? row_first_q[s] : cycle;
        checks++;
        if (weight_from[p][$] > first && weight_from[p][$] <= cycle) weight_spans++;
        if (!weight_ok(p, first, hdr[103:96])) begin
          $error("source %0d: read header weight %0d, first presented at cycle %0d", s,
                 hdr[103:96], first);
          errors++;
        end
        if (rd_send[p].size() == 0) begin
          $error("source %0d: read request with none expected", s);
          errors++;
          return;
        end
        k = rd_send[p].pop_front();
      end else if (hdr[1:0] == 2'd1) begin
        if (wr_send[p].size() == 0) begin
          $error("source %0d: write request with none expected", s);
          errors++;
          return;
        end
        k = wr_send[p].pop_front();
        expect_class(p, k, 2'(s % 4));
      end else begin
        $error("source %0d: opcode %0d", s, hdr[1:0]);
        errors++;
        return;
      end
      if (mix_on && pieces[k].id == 6'd5 && p < 2) begin
        int d;
        d = hdr[0] ? 0 : 1;
        if (mix_rows[d] == 0) mix_first[d] = cycle;
        mix_last[d] = cycle;
        mix_rows[d]++;
      end
      asm_open[s]   = 1'b1;
      asm_piece[s]  = k;
      piece_sent[k] = 1'b1;
      asm_slots[s].delete();
    end
    // Every slot that leaves the bridge must be fully defined
    for (int i = 0; i < n; i++) begin
      checks++;
      if ($isunknown(ob_src_row[1024*s+128*i+:128])) begin
        $error("source %0d: slot %0d of a row has unknown bits: %h", s, i,
               ob_src_row[1024*s+128*i+:128]);
        errors++;
      end
      asm_slots[s].push_back(ob_src_row[1024*s+128*i+:128]);
    end
    if (ob_src_eom[s]) begin
      asm_open[s] = 1'b0;
      check_msg(s);
    end
  endtask

  task automatic check_msg(input int s);
    int unsigned k;
    piece_t pc;
    logic [127:0] hdr;
    int unsigned nstrb;
    int unsigned first_slot;
    logic [255:0] strb;
    rsp_t rs;
    k   = asm_piece[s];
    pc  = pieces[k];
    hdr = asm_slots[s][0];
    checks++;
    if (hdr[4:2] != {1'b0, pc.cls} || s % 4 != pc.cls || hdr[13:12] != pc.port ||
        hdr[31:24] != DIE_ID || hdr[39:32] != pc.user || hdr[95:48] != pc.addr ||
        hdr[5] != 1'b0 ||
        hdr[127:104] != 24'd0 || (hdr[1:0] != 2'd0 && hdr[103:96] != 8'd0)) begin
      $error("source %0d piece %0d: header %h, expected class %0d addr %h user %h", s, k, hdr,
             pc.cls, pc.addr, pc.user);
      errors++;
    end
    rs.piece = k;
    rs.due   = cycle + 4 + ((stream_on || link_on) ? 0 : urand(urand(4) == 0 ? 300 : 60));

    // The class-changing ID is answered newest class first
    if (mix_on && pc.id == 6'd5) rs.due = cycle + 4 + 80 * (3 - pc.cls) + urand(8);

    // The order phase answers class 3 first, and each class in the order it was sent
    if (pc.is_write && pc.addr == ORDER_ADDR) begin
      rs.due = cycle + 40 + 60 * (3 - pc.cls);
      if (rs.due < order_due[pc.cls]) rs.due = order_due[pc.cls];
      order_due[pc.cls] = rs.due;
    end

    // Class 0 of port 2 gets no answers for a while; its other classes must still return data
    if (pc.port == 2 && pc.cls == 2'd0 && cycle >= hold_from && cycle < hold_to) rs.due = hold_to;
    rs.pool = 1'(urand(2));
    rs.resp = (urand(40) == 0) ? 2'd2 : ((urand(80) == 0) ? 2'd3 : 2'd0);
    rs.tag = hdr[23:14];
    piece_tag[k] = hdr[23:14];
    if (!pc.is_write) begin
      if (hdr[10:6] != 0 || hdr[11] || hdr[46:42] != pc.len || asm_slots[s].size() != 1 ||
          hdr[23:22] != 0) begin
        $error("source %0d read piece %0d: LEN %0d PARTIAL %0d RLEN %0d, expected RLEN %0d", s, k,
               hdr[10:6], hdr[11], hdr[46:42], pc.len);
        errors++;
      end
      if (rd_tag_busy[pc.port][hdr[21:14]]) begin
        $error("port %0d: read tag %0d reused while open", pc.port, hdr[21:14]);
        errors++;
      end
      rd_tag_busy[pc.port][hdr[21:14]] = 1'b1;
    end else begin
      nstrb = pc.partial ? (pc.len > 8 ? 2 : 1) : 0;
      first_slot = pc.addr[7:4];
      if (hdr[10:6] != pc.len || hdr[11] != pc.partial || hdr[46:42] != 0 ||
          asm_slots[s].size() != 1 + nstrb + pc.len) begin
        $error("source %0d write piece %0d: LEN %0d PARTIAL %0d slots %0d, expected %0d %0d", s, k,
               hdr[10:6], hdr[11], asm_slots[s].size(), pc.len, pc.partial);
        errors++;
      end else begin
        strb = '0;
        for (int d = 0; d < pc.len; d++) strb[16*d+:16] = pc.strb[16*(first_slot+d)+:16];
        if (nstrb > 0 && asm_slots[s][1] != strb[127:0]) begin
          $error("source %0d write piece %0d: strobe slot 0 %h, expected %h", s, k,
                 asm_slots[s][1], strb[127:0]);
          errors++;
        end
        if (nstrb > 1 && asm_slots[s][2] != strb[255:128]) begin
          $error("source %0d write piece %0d: strobe slot 1 %h, expected %h", s, k,
                 asm_slots[s][2], strb[255:128]);
          errors++;
        end
        // Bytes whose strobe is clear must be sent as zero
        for (int d = 0; d < pc.len; d++) begin
          checks++;
          for (int b = 0; b < 16; b++) begin
            if (!strb[16*d+b] && asm_slots[s][1+nstrb+d][8*b+:8] !== 8'h00) begin
              $error("source %0d write piece %0d: data slot %0d byte %0d is %h without strobe", s,
                     k, d, b, asm_slots[s][1+nstrb+d][8*b+:8]);
              errors++;
              d = pc.len;
              break;
            end
          end
        end
        for (int d = 0; d < pc.len; d++) begin
          for (int b = 0; b < 16; b++) begin
            if (strb[16*d+b] && asm_slots[s][1+nstrb+d][8*b+:8] !== pc.data[8*(16*(first_slot+d)+b)+:8])
            begin
              $error("source %0d write piece %0d: data slot %0d byte %0d is %h, expected %h", s, k,
                     d, b, asm_slots[s][1+nstrb+d][8*b+:8], pc.data[8*(16*(first_slot+d)+b)+:8]);
              errors++;
              d = pc.len;
              break;
            end
          end
        end
      end
      if (wr_tag_busy[pc.port][hdr[23:14]]) begin
        $error("port %0d: write tag %0d reused while open", pc.port, hdr[23:14]);
        errors++;
      end
      wr_tag_busy[pc.port][hdr[23:14]] = 1'b1;
    end
    rsp_wait.push_back(rs);
  endtask

  // Remote side: the packer takes rows and rebuilds messages, the receive buffer
  // serves answers per VC two cycles after a request. A flush is applied after
  // the rows of its own cycle, as in the bridge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ob_src_ready <= '0;
      for (int s = 0; s < 16; s++) begin
        asm_open[s] = 1'b0;
        asm_slots[s].delete();
      end
      cn_req_ready <= 1'b0;
      rb_vc_avail <= '0;
      rb_rsp_valid <= 1'b0;
      rb_rsp_vc <= '0;
      rb_rsp_row <= '0;
      rb_rsp_first <= '0;
      rb_rsp_count <= '0;
      st1_valid <= 1'b0;
      for (int v = 0; v < 4; v++) begin
        vc_pos[v] = 0;
        vc_pend[v].delete();
        vc_stream[v].delete();
        vc_pend_end[v].delete();
        vc_stream_end[v].delete();
        free_exp[v][0].delete();
        free_exp[v][1].delete();
        free_left[v]   = '{0, 0};
        vc_msg_left[v] = 0;
      end
      rsp_wait.delete();
    end else if (lc_flush) begin
      for (int s = 0; s < 16; s++) begin
        if (ob_src_valid[s] && ob_src_ready[s]) take_row(s);
      end
      ob_src_ready <= (stream_on || mix_on || link_on) ? '1 : 16'($urandom) | 16'($urandom);
      flush_model();
      cn_req_ready <= 1'b0;
      rb_vc_avail <= '0;
      rb_rsp_valid <= 1'b0;
      st1_valid <= 1'b0;
    end else begin
      for (int s = 0; s < 16; s++) begin
        if (ob_src_valid[s] && ob_src_ready[s]) take_row(s);
      end
      ob_src_ready <= (stream_on || mix_on) ? '1 : 16'($urandom) | 16'($urandom);
      if (churn_stall) ob_src_ready <= '0;

      // Frees come back in message order per VC and pool, several messages to a report
      if (cn_free_valid) check_free();

      // Move due answers into the VC streams, keeping the order phase in order per class
      order_wait = '{0, 0, 0, 0};
      for (int i = 0; i < rsp_wait.size(); i++) begin
        piece_t pc;
        bit order;
        pc = pieces[rsp_wait[i].piece];
        order = pc.is_write && (pc.addr == ORDER_ADDR);
        if (rsp_wait[i].due <= cycle && urand(2) == 0 && !(order && order_wait[pc.cls])) begin
          queue_answer(rsp_wait[i]);
          rsp_wait.delete(i);
          i--;
        end else if (order) begin
          order_wait[pc.cls] = 1'b1;
        end
      end
      for (int v = 0; v < 4; v++) begin
        int unsigned arrive;
        arrive = 1 + urand(8);
        while (arrive > 0 && vc_pend[v].size() > 0) begin
          vc_stream[v].push_back(vc_pend[v].pop_front());
          vc_stream_end[v].push_back(vc_pend_end[v].pop_front());
          arrive--;
        end
      end

      // Serve the request taken this cycle
      // A message counts as handed over once its last slot was served outside a flush
      if (rb_rsp_valid) begin
        foreach (out_ends[j]) mark_seen(out_ends[j]);
      end
      out_ends = st1_ends;
      st1_ends.delete();
      rb_rsp_valid <= st1_valid;
      rb_rsp_vc <= st1_vc;
      rb_rsp_row <= st1_row;
      rb_rsp_first <= st1_first;
      rb_rsp_count <= st1_count;
      st1_valid <= 1'b0;
      // Measure how fast rows drain while answers wait in the streaming phase
      if (stream_on && rb_vc_avail[7:4] != 4'd0) begin
        drain_cycles++;
        if (cn_req_valid && cn_req_ready) drain_rows++;
      end

      // Measure the same in the random phase, over the cycles in which the buffer is ready
      if (gen_on && !stream_on && !tail_on && !link_on && cn_req_ready && rb_vc_avail[7:4] != 4'd0) begin
        busy_cycles++;
        if (cn_req_valid) busy_rows++;
      end
      if (u_dut.u_rsp.u_parse.step_go && !u_dut.u_rsp.u_parse.pass_done) parse_splits++;
      if (cn_req_valid && cn_req_ready) begin
        int v;
        int first;
        int count;
        int starts;
        logic [1023:0] row;
        v = cn_req_vc - 4;
        checks++;
        if (cn_req_vc < 4 || vc_stream[v].size() == 0) begin
          $error("consumer request for VC %0d with nothing available", cn_req_vc);
          errors++;
        end else begin
          first = vc_pos[v] % 8;
          count = 8 - first;
          if (count > vc_stream[v].size()) count = vc_stream[v].size();
          for (int k = 0; k < 8; k++) row[128*k+:128] = {$urandom, $urandom, $urandom, $urandom};
          starts = 0;
          for (int k = 0; k < count; k++) begin
            int end_of;
            row[128*(first+k)+:128] = vc_stream[v].pop_front();
            end_of = vc_stream_end[v].pop_front();
            if (end_of >= 0) st1_ends.push_back(end_of);
            if (vc_msg_left[v] == 0) begin
              starts++;
              vc_msg_left[v] = row[128*(first+k)+6+:5];
            end else begin
              vc_msg_left[v]--;
            end
          end
          rows_served++;
          if (starts >= 3) rows_multi++;
          vc_pos[v] += count;
          st1_valid <= 1'b1;
          st1_vc <= cn_req_vc;
          st1_row <= row;
          st1_first <= 3'(first);
          st1_count <= 4'(count);
        end
      end
      cn_req_ready <= stream_on || (urand(5) != 0);
      for (int v = 0; v < 4; v++) rb_vc_avail[4+v] <= (vc_stream[v].size() > 0);
    end
  end

  task automatic queue_answer(input rsp_t rs);
    piece_t pc;
    logic [127:0] hdr;
    free_t fr;
    int v;
    pc = pieces[rs.piece];
    v = pc.cls;
    hdr = '0;
    hdr[1:0] = pc.is_write ? 2'd3 : 2'd2;
    hdr[4:2] = 3'(4 + pc.cls);
    hdr[5] = rs.pool;
    hdr[10:6] = pc.is_write ? 5'd0 : pc.len;
    hdr[13:12] = pc.port;
    hdr[23:14] = rs.tag;
    hdr[31:24] = pc.user;
    hdr[39:32] = DIE_ID;
    hdr[41:40] = rs.resp;
    hdr[95:48] = pc.addr;
    vc_pend[v].push_back(hdr);
    vc_pend_end[v].push_back(pc.is_write ? int'(rs.piece) : -1);
    if (!pc.is_write) begin
      for (int d = 0; d < pc.len; d++) begin
        logic [127:0] slot;
        for (int b = 0; b < 16; b++) slot[8*b+:8] = pattern(pc.addr + 16 * d + b);
        vc_pend[v].push_back(slot);
        vc_pend_end[v].push_back((d == pc.len - 1) ? int'(rs.piece) : -1);
      end
    end
    piece_resp[rs.piece] = rs.resp;

    // The remote memory performs a write when it answers
    if (pc.is_write && pc.addr == ORDER_ADDR) begin
      checks++;
      if (order_done > 0 && rs.piece < order_last) begin
        $error("order phase: write piece %0d performed after the newer piece %0d", rs.piece,
               order_last);
        errors++;
      end
      order_last = rs.piece;
      order_done++;
    end
    fr.pool  = rs.pool;
    fr.total = pc.is_write ? 5'd1 : 5'(1 + pc.len);
    fr.piece = rs.piece;
    free_exp[v][rs.pool].push_back(fr);
  endtask

  task automatic check_free();
    int v;
    int pool;
    free_t fr;
    v = cn_free_vc - 4;
    pool = cn_free_pool;
    checks++;
    if (cn_free_vc < 4) begin
      $error("free on VC %0d", cn_free_vc);
      errors++;
      return;
    end
    free_left[v][pool] += cn_free_cnt;

    // Retire the messages that the report covers; each must have been read whole
    while (free_exp[v][pool].size() > 0 && free_exp[v][pool][0].total <= free_left[v][pool]) begin
      fr = free_exp[v][pool].pop_front();
      free_left[v][pool] -= fr.total;
      if (!piece_seen[fr.piece]) begin
        $error("free on VC %0d pool %0d covers piece %0d before it was read", cn_free_vc, pool,
               fr.piece);
        errors++;
      end
      piece_freed[fr.piece] = 1'b1;
    end
    if (free_left[v][pool] != 0 &&
        (free_exp[v][pool].size() == 0 || !piece_seen[free_exp[v][pool][0].piece])) begin
      $error("free on VC %0d pool %0d: %0d slots more than the messages read", cn_free_vc, pool,
             free_left[v][pool]);
      errors++;
      free_left[v][pool] = 0;
    end
  endtask

  // Every message read must have been freed once traffic stops
  task automatic check_all_freed();
    for (int v = 0; v < 4; v++) begin
      for (int pool = 0; pool < 2; pool++) begin
        checks++;
        if (free_exp[v][pool].size() != 0 || free_left[v][pool] != 0) begin
          $error("VC %0d pool %0d: %0d messages not freed, %0d slots over", 4 + v, pool,
                 free_exp[v][pool].size(), free_left[v][pool]);
          errors++;
        end
      end
    end
  endtask

  // A flush completes every sent piece with SLVERR, but for those already handed over
  task automatic flush_model();
    int unsigned n_open;
    n_open = 0;
    for (int k = 0; k < pieces.size(); k++) begin
      // A piece handed over but not yet freed may complete either way
      if (piece_sent[k] && !piece_freed[k]) begin
        n_open++;
        if (piece_seen[k]) piece_alt[k] = 1'b1;
        else piece_resp[k] = 2'd2;
        piece_freed[k] = 1'b1;
      end
    end
    for (int s = 0; s < 16; s++) begin
      asm_open[s] = 1'b0;
      asm_slots[s].delete();
    end
    for (int v = 0; v < 4; v++) begin
      vc_pos[v] = 0;
      vc_pend[v].delete();
      vc_stream[v].delete();
      vc_pend_end[v].delete();
      vc_stream_end[v].delete();
      free_exp[v][0].delete();
      free_exp[v][1].delete();
      free_left[v]   = '{0, 0};
      vc_msg_left[v] = 0;
    end
    rsp_wait.delete();
    st1_ends.delete();
    out_ends.delete();
    $display("tb_axi_out: flush completes %0d open pieces with SLVERR", n_open);
    for (int p = 0; p < NPORT; p++) begin
      for (int i = 0; i < 64; i++) wr_unans[p][i] = 0;
      for (int t = 0; t < 256; t++) rd_tag_busy[p][t] = 1'b0;
      for (int t = 0; t < 1024; t++) wr_tag_busy[p][t] = 1'b0;
    end
  endtask

endmodule
