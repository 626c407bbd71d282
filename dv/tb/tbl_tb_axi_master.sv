// AXI4 requester model

module tbl_tb_axi_master #(
    parameter int INST = 0,
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         awvalid,
    input  logic         awready,
    output logic [  5:0] awid,
    output logic [ 47:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic [  3:0] awqos,
    output logic [  7:0] awuser,
    output logic         wvalid,
    input  logic         wready,
    output logic [511:0] wdata,
    output logic [ 63:0] wstrb,
    output logic         wlast,
    input  logic         bvalid,
    output logic         bready,
    input  logic [  5:0] bid,
    input  logic [  1:0] bresp,
    output logic         arvalid,
    input  logic         arready,
    output logic [  5:0] arid,
    output logic [ 47:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic [  3:0] arqos,
    output logic [  7:0] aruser,
    input  logic         rvalid,
    output logic         rready,
    input  logic [  5:0] rid,
    input  logic [511:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast
);

  import tbl_tb_ref::*;

  localparam int M = INST * NUM_PORT + PORT;

  typedef struct packed {
    bit [511:0] data;
    bit [63:0]  strb;
    bit         last;
  } wbeat_t;

  txn_t          aw_q         [     $];
  txn_t          ar_q         [     $];
  wbeat_t        w_q          [     $];
  bit     [63:0] rng;
  bit     [ 3:0] qos_of_id    [NUM_ID];
  bit     [ 1:0] last_class   [NUM_ID];
  bit            id_used      [NUM_ID];
  int            id_requests  [NUM_ID];
  int            stream_index;
  txn_t          aw_cur;
  txn_t          ar_cur;

  initial begin
    rng = rng_seed(100 + M);
    stream_index = 0;
    for (int i = 0; i < NUM_ID; i++) begin
      qos_of_id[i]   = 4'(rng_next(rng));
      id_requests[i] = 0;
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    {awid, awaddr, awlen, awsize, awburst, awqos, awuser} = '0;
    {wdata, wstrb, wlast} = '0;
    {arid, araddr, arlen, arsize, arburst, arqos, aruser} = '0;
  end

  function automatic int pick(int span);
    return (span <= 1) ? 0 : int'(rng_next(rng) % 64'(span));
  endfunction

  function automatic bit chance(int pct);
    return pick(100) < pct;
  endfunction

  // Queue one request and, for a write, its data beats
  function automatic void enqueue(txn_t t);
    bit     [47:0] a;
    bit     [63:0] mask;
    wbeat_t        beat;
    t.serial = 32'(mstat[M].generated);
    if (t.burst == BURST_WRAP) req_cover.wrap++;
    if (t.size != 3'd6) req_cover.narrow++;
    if (t.is_fixed) req_cover.fixed++;
    if (id_used[t.id] && last_class[t.id] != t.qos[3:2]) req_cover.class_change++;
    id_used[t.id] = 1'b1;
    last_class[t.id] = t.qos[3:2];
    if (t.is_write) begin
      for (int n = 0; n <= int'(t.len); n++) begin
        a    = beat_addr(t.addr, t.len, t.size, t.burst, n);
        mask = lane_mask(a, t.size);
        for (int w = 0; w < 8; w++) beat.data[64*w+:64] = rng_next(rng);
        beat.strb = (!t.is_fixed && mcfg[M].partial_pct > 0 && chance(mcfg[M].partial_pct)) ?
            (mask & rng_next(rng)) : mask;
        beat.last = (n == int'(t.len));
        if (beat.strb != mask) req_cover.partial++;
        if (!t.is_fixed) exp_write(peer(INST), a, beat.data, beat.strb);
        w_q.push_back(beat);
      end
      aw_q.push_back(t);
    end else begin
      ar_q.push_back(t);
    end
    add_request(M, t);
    mstat[M].generated++;
  endfunction

  // Set by a test to start every INCR burst at a multiple of its own size
  bit align_bursts = 1'b0;

  // Set by a test: size of each streamed request, and the address step between them
  int stream_bytes = 64;
  int stream_stride = 64;

  // Set by a test to keep random requests off one class, moving each ID to a class of its own
  int avoid_class = -1;

  // Set by a test: requests held in each address queue, and four W beats for each
  int queue_depth = 4;

  // Set by a test so that a seed gives the same requests whatever the timing. The ready draws
  // then come from a generator of their own, and a line search always makes its four draws.
  bit steady_stream = 1'b0;
  bit [63:0] ready_rng;

  function automatic void restart_stream(int stream);
    rng = rng_seed(2 * stream);
    ready_rng = rng_seed(2 * stream + 1);
  endfunction

  function automatic int aligned(int offset, int total);
    return align_bursts ? offset - offset % total : offset;
  endfunction

  // Pick a burst shape that stays inside one 512 B line
  function automatic void shape(ref txn_t t, input bit narrow, input bit wrap);
    int bytes, beats, min_beats, max_beats, total, offset, span;
    t.size = narrow ? 3'(3 + pick(3)) : 3'd6;
    bytes = 1 << t.size;
    min_beats = (mcfg[M].min_bytes + bytes - 1) / bytes;
    max_beats = mcfg[M].max_bytes / bytes;
    if (min_beats < 1) min_beats = 1;
    if (max_beats > 256) max_beats = 256;
    if (wrap) begin
      if (min_beats < 2) min_beats = 2;
      if (max_beats > 16) max_beats = 16;
      beats = 2;
      while (beats < min_beats) beats = beats * 2;
      span = 0;
      for (int b = beats; b <= max_beats; b = b * 2) span++;
      for (int i = pick(span); i > 0; i--) beats = beats * 2;
      if (beats > max_beats) begin
        wrap = 1'b0;
      end else begin
        total   = beats * bytes;
        offset  = pick(LINE_BYTES / total) * total + pick(beats) * bytes;
        t.burst = BURST_WRAP;
        t.len   = 8'(beats - 1);
        t.addr  = t.addr + 48'(offset);
        return;
      end
    end
    beats   = min_beats + pick(max_beats - min_beats + 1);
    total   = beats * bytes;
    offset  = aligned(pick((LINE_BYTES - total) / bytes + 1) * bytes, total);
    t.burst = BURST_INCR;
    t.len   = 8'(beats - 1);
    t.addr  = t.addr + 48'(offset);
  endfunction

  // Drop every queued request and beat when the port is reset
  function automatic void flush();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    mstat[M].queued = 0;
  endfunction

  function automatic bit [3:0] qos_for(bit [5:0] id);
    if (mcfg[M].force_class >= 0) return {2'(mcfg[M].force_class), 2'(pick(4))};

    // Move the ID to another class every few of its requests
    if (mcfg[M].class_every > 0) begin
      id_requests[id]++;
      if (id_requests[id] % mcfg[M].class_every == 0)
        qos_of_id[id][3:2] = qos_of_id[id][3:2] + 2'(1 + pick(3));
      return qos_of_id[id];
    end
    if (mcfg[M].qos_change_pct > 0 && chance(mcfg[M].qos_change_pct))
      qos_of_id[id] = 4'(rng_next(rng));
    return qos_of_id[id];
  endfunction

  // Make one random request, if a free line is found
  function automatic void gen_random(bit same_id);
    txn_t t;
    int   line;
    int   candidate;
    bit   found;
    t = '0;
    t.user = die_id[peer(INST)];
    t.exp_resp = RESP_OKAY;
    t.is_write = chance(mcfg[M].write_pct);
    t.id = same_id ? 6'(21 + PORT) : 6'(pick(NUM_ID));

    // Replace the drawn ID after the draw, so that the random stream stays the same
    if (!same_id && mcfg[M].only_id >= 0) t.id = 6'(mcfg[M].only_id);
    t.qos = same_id ? {2'(mstat[M].generated), 2'(pick(4))} : qos_for(t.id);
    if (!same_id && avoid_class >= 0 && t.qos[3:2] == 2'(avoid_class))
      t.qos[3:2] = 2'(avoid_class + 1 + int'(t.id) % 3);

    if (mcfg[M].fixed_pct > 0 && chance(mcfg[M].fixed_pct)) begin
      t.is_fixed = 1'b1;
      t.burst = BURST_FIXED;
      t.size = chance(mcfg[M].narrow_pct) ? 3'(3 + pick(3)) : 3'd6;
      t.len = 8'(pick(4));
      t.addr = fixed_base(M) + 48'(pick(4096) * 64);
      t.exp_resp = RESP_SLVERR;
      enqueue(t);
      return;
    end

    found = 1'b0;
    line  = 0;
    for (int tries = 0; tries < 4 && !(found && !steady_stream); tries++) begin
      candidate = pick(NUM_LINES);
      if (!found && !line_busy[M*NUM_LINES+candidate]) begin
        line  = candidate;
        found = 1'b1;
      end
    end
    if (!found) return;
    t.has_line = 1'b1;
    t.line = 12'(line);
    t.addr = region_base(M) + 48'(line * LINE_BYTES);
    shape(t, mcfg[M].narrow_pct > 0 && chance(mcfg[M].narrow_pct), mcfg[M].wrap_pct > 0 && chance(
          mcfg[M].wrap_pct));
    enqueue(t);
  endfunction

  // Make the next full write or read of a stream
  function automatic void gen_stream(bit is_write);
    txn_t t;
    int   step;
    step = (stream_stride > stream_bytes) ? stream_stride : stream_bytes;
    t = '0;
    t.is_write = is_write;
    t.user = die_id[peer(INST)];
    t.id = 6'(stream_index % 8);
    t.qos = 4'h0;
    t.addr = region_base(M) + (48'(stream_index) * 48'(step)) % 48'h10_0000;
    t.len = 8'(stream_bytes / 64 - 1);
    t.size = 3'd6;
    t.burst = BURST_INCR;
    t.exp_resp = RESP_OKAY;
    stream_index++;
    enqueue(t);
  endfunction

  // Generate at most one request per cycle
  always @(posedge clk) begin
    if (mcfg[M].go && mstat[M].generated < mcfg[M].target && aw_q.size() < queue_depth &&
        ar_q.size() < queue_depth && w_q.size() < 4 * queue_depth &&
        outstanding[M] < mcfg[M].max_outstanding) begin
      case (mcfg[M].mode)
        MODE_RANDOM: gen_random(1'b0);
        MODE_SAME_ID: gen_random(1'b1);
        MODE_STREAM_WR: gen_stream(1'b1);
        MODE_STREAM_RD: gen_stream(1'b0);
        default: ;
      endcase
    end
    if (!mcfg[M].go) stream_index = mcfg[M].stream_start;
    mstat[M].queued = aw_q.size() + ar_q.size() + w_q.size();
  end

  // Write address channel
  always @(posedge clk) begin
    txn_t t;
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else begin
      if (awvalid && !awready) mstat[M].aw_stall++;
      if (awvalid && awready) begin
        note_accepted(M, 1'b1, aw_cur.id, aw_cur.serial);
        mstat[M].aw_sent++;
        if (mstat[M].aw_first_cycle < 0) mstat[M].aw_first_cycle = cycle;
      end
      if (!awvalid || awready) begin
        if (aw_q.size() > 0) begin
          t = aw_q.pop_front();
          aw_cur = t;
          awvalid <= 1'b1;
          awid <= t.id;
          awaddr <= t.addr;
          awlen <= t.len;
          awsize <= t.size;
          awburst <= t.burst;
          awqos <= t.qos;
          awuser <= t.user;
        end else begin
          awvalid <= 1'b0;
        end
      end
    end
  end

  // Write data channel
  always @(posedge clk) begin
    wbeat_t beat;
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else begin
      if (wvalid && !wready) mstat[M].w_stall++;
      if (wvalid && wready) begin
        mstat[M].w_sent++;
        if (mstat[M].w_first_cycle < 0) mstat[M].w_first_cycle = cycle;
      end
      if (!wvalid || wready) begin
        if (w_q.size() > 0) begin
          beat = w_q.pop_front();
          wvalid <= 1'b1;
          wdata  <= beat.data;
          wstrb  <= beat.strb;
          wlast  <= beat.last;
        end else begin
          wvalid <= 1'b0;
        end
      end
    end
  end

  // Read address channel
  always @(posedge clk) begin
    txn_t t;
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else begin
      if (arvalid && !arready) mstat[M].ar_stall++;
      if (arvalid && arready) begin
        note_accepted(M, 1'b0, ar_cur.id, ar_cur.serial);
        mstat[M].ar_sent++;
        if (mstat[M].ar_first_cycle < 0) mstat[M].ar_first_cycle = cycle;
      end
      if (!arvalid || arready) begin
        if (ar_q.size() > 0) begin
          t = ar_q.pop_front();
          ar_cur = t;
          arvalid <= 1'b1;
          arid <= t.id;
          araddr <= t.addr;
          arlen <= t.len;
          arsize <= t.size;
          arburst <= t.burst;
          arqos <= t.qos;
          aruser <= t.user;
        end else begin
          arvalid <= 1'b0;
        end
      end
    end
  end

  // Responses, checked by the scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
      rready <= 1'b0;
    end else begin
      if (bvalid && bready) check_b(M, bid, bresp);
      if (rvalid && rready) check_r(M, rid, rdata, rresp, rlast);
      if (steady_stream) begin
        bready <= int'(rng_next(ready_rng) % 64'd100) < mcfg[M].bready_pct;
        rready <= int'(rng_next(ready_rng) % 64'd100) < mcfg[M].rready_pct;
      end else begin
        bready <= chance(mcfg[M].bready_pct);
        rready <= chance(mcfg[M].rready_pct);
      end
    end
  end

endmodule
