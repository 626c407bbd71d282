// HBM subordinate model

module tbl_tb_hbm #(
    parameter int INST = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          awvalid,
    output logic          awready,
    input  logic [   3:0] awid,
    input  logic [  47:0] awaddr,
    input  logic [   7:0] awlen,
    input  logic [   2:0] awsize,
    input  logic [   1:0] awburst,
    input  logic          wvalid,
    output logic          wready,
    input  logic [1023:0] wdata,
    input  logic [ 127:0] wstrb,
    input  logic          wlast,
    output logic          bvalid,
    input  logic          bready,
    output logic [   3:0] bid,
    output logic [   1:0] bresp,
    input  logic          arvalid,
    output logic          arready,
    input  logic [   3:0] arid,
    input  logic [  47:0] araddr,
    input  logic [   7:0] arlen,
    input  logic [   2:0] arsize,
    input  logic [   1:0] arburst,
    output logic          rvalid,
    input  logic          rready,
    output logic [   3:0] rid,
    output logic [1023:0] rdata,
    output logic [   1:0] rresp,
    output logic          rlast
);

  import tbl_tb_ref::*;

  localparam int NUM_HBM_ID = 16;
  localparam int MAX_OUTSTANDING = 256;

  typedef struct packed {
    bit [3:0]  id;
    bit [47:0] addr;
    bit [7:0]  len;
    bit [2:0]  size;
    bit [1:0]  burst;
    longint    due;
  } hreq_t;

  typedef struct packed {
    bit [1023:0] data;
    bit [127:0]  strb;
    bit          last;
  } hbeat_t;

  bit     [511:0] mem                    [bit                          [41:0]];
  hreq_t          aw_q                   [         $];
  hbeat_t         w_q                    [         $];
  hreq_t          b_pend                 [NUM_HBM_ID]                          [$];
  hreq_t          r_pend                 [NUM_HBM_ID]                          [$];
  int             w_beat = 0;
  hreq_t          r_cur;
  int             r_beat = 0;
  bit             r_busy = 1'b0;
  bit     [ 63:0] rng;

  // Classes whose B and R responses are held back, set by a test
  bit     [  3:0] hold_class = 4'h0;

  // Classes whose R responses alone are held back, set by a test
  bit     [  3:0] hold_read_class = 4'h0;

  // Hold AWREADY low while the W channel keeps taking beats, set by a test
  bit             hold_aw = 1'b0;

  // Hold ARREADY low, set by a test
  bit             hold_ar = 1'b0;

  // Response code of the R beat at each 128 B address, set by a test; OKAY where absent
  bit     [  1:0] beat_resp              [bit                          [40:0]];

  // Transactions of each class taken and not yet answered
  int             class_active           [         4] = '{default: 0};

  // Bytes written per AXI ID, so per source port and class of the peer
  longint         wr_bytes_id            [NUM_HBM_ID] = '{default: 0};

  initial begin
    rng = rng_seed(200 + INST);
    awready = 1'b0;
    wready = 1'b0;
    arready = 1'b0;
    bvalid = 1'b0;
    rvalid = 1'b0;
    bid = '0;
    bresp = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
  end

  function automatic int pick(int span);
    return (span <= 1) ? 0 : int'(rng_next(rng) % 64'(span));
  endfunction

  function automatic bit [511:0] read_line(bit [47:0] addr);
    if (mem.exists(addr[47:6])) return mem[addr[47:6]];
    return pattern_line(INST, addr[47:6]);
  endfunction

  function automatic longint due_cycle();
    int span;
    span = hcfg[INST].max_latency - hcfg[INST].min_latency + 1;
    return cycle + longint'(hcfg[INST].min_latency + pick(span));
  endfunction

  // Check a burst's address, owner and boundaries
  function automatic void check_burst(string kind, bit [3:0] id, bit [47:0] addr, bit [7:0] len,
                                      bit [2:0] size, bit [1:0] burst);
    bit [47:0] first, last, bytes;
    int owner;
    bytes = 48'd1 << size;
    if (burst == BURST_FIXED || burst == 2'd3)
      fail($sformatf(
           "HBM %0d: %s burst at %h with burst type %0d size %0d", INST, kind, addr, burst, size));
    if (burst == BURST_WRAP) begin
      first = addr & ~(bytes * (48'(len) + 1) - 1);
      last  = first + bytes * (48'(len) + 1) - 1;
    end else begin
      first = addr;
      last  = (addr & ~(bytes - 1)) + bytes * (48'(len) + 1) - 1;
    end
    if (first[47:8] != last[47:8] || first[47:12] != last[47:12]) begin
      hstat[INST].boundary_errors++;
      fail($sformatf(
           "HBM %0d: %s burst %h..%h crosses a 256 B or 4 KB boundary", INST, kind, first, last));
    end
    if (in_fixed_region(addr)) begin
      fail($sformatf("HBM %0d: %s burst at %h reached HBM from a FIXED burst", INST, kind, addr));
      return;
    end
    owner = region_owner(addr);
    if (owner < 0 || owner / NUM_PORT != peer(INST))
      fail($sformatf("HBM %0d: %s burst at %h outside every peer port's range", INST, kind, addr));
    else if (int'(id[3:2]) != owner % NUM_PORT)
      fail($sformatf(
           "HBM %0d: %s burst at %h from port %0d carries ID %h",
           INST,
           kind,
           addr,
           owner % NUM_PORT,
           id
           ));
    hstat[INST].active++;
    if (hstat[INST].active > hstat[INST].max_active) hstat[INST].max_active = hstat[INST].active;
    if (hstat[INST].active > MAX_OUTSTANDING)
      fail($sformatf("HBM %0d: %0d transactions outstanding", INST, hstat[INST].active));
  endfunction

  // Write one beat of the head write burst
  function automatic void write_beat(hreq_t req, hbeat_t beat, int n);
    bit [47:0] a, base, bytes, line;
    bit [511:0] value;
    bit [127:0] lanes;
    bytes = 48'd1 << req.size;
    a = beat_addr(req.addr, req.len, req.size, req.burst, n);
    base = a & ~48'h7F;
    lanes = ((req.size >= 3'd7) ? {128{1'b1}} : ((128'd1 << (128'd1 << req.size)) - 128'd1))
        << (a[6:0] & ~7'(bytes - 1));
    if ((beat.strb & ~lanes) != '0)
      fail($sformatf("HBM %0d: write beat at %h has strobes outside its lanes", INST, a));
    if (beat.last != (n == int'(req.len)))
      fail($sformatf(
           "HBM %0d: WLAST %0d on beat %0d of a %0d-beat burst at %h",
           INST,
           beat.last,
           n,
           req.len + 1,
           req.addr
           ));
    for (int h = 0; h < 2; h++) begin
      if (beat.strb[64*h+:64] != '0) begin
        line  = base + 48'(64 * h);
        value = read_line(line);
        for (int b = 0; b < 64; b++) if (beat.strb[64*h+b]) value[8*b+:8] = beat.data[512*h+8*b+:8];
        mem[line[47:6]] = value;
      end
    end
    hstat[INST].wr_bytes += longint'($countones(beat.strb));
    wr_bytes_id[req.id] += longint'($countones(beat.strb));
  endfunction

  function automatic bit [1023:0] read_beat(hreq_t req, int n);
    bit [47:0] a;
    a = beat_addr(req.addr, req.len, req.size, req.burst, n) & ~48'h7F;
    return {read_line(a + 48'd64), read_line(a)};
  endfunction

  function automatic bit [1:0] beat_code(hreq_t req, int n);
    bit [47:0] a;
    a = beat_addr(req.addr, req.len, req.size, req.burst, n);
    return beat_resp.exists(a[47:7]) ? beat_resp[a[47:7]] : RESP_OKAY;
  endfunction

  // Pick a ready ID at random, in order within each ID
  function automatic int pick_ready(bit is_read);
    int start, id;
    start = pick(NUM_HBM_ID);
    for (int i = 0; i < NUM_HBM_ID; i++) begin
      id = (start + i) % NUM_HBM_ID;
      if (hold_class[id%4] || (is_read && hold_read_class[id%4])) continue;
      if (is_read) begin
        if (r_pend[id].size() > 0 && r_pend[id][0].due <= cycle) return id;
      end else begin
        if (b_pend[id].size() > 0 && b_pend[id][0].due <= cycle) return id;
      end
    end
    return -1;
  endfunction

  // Address and data acceptance
  always @(posedge clk) begin
    hreq_t  req;
    hbeat_t beat;
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;

      // Forget the transactions of a controller that is reset under traffic
      aw_q.delete();
      w_q.delete();
      for (int i = 0; i < NUM_HBM_ID; i++) begin
        b_pend[i].delete();
        r_pend[i].delete();
      end
      w_beat = 0;
      class_active = '{default: 0};
      hstat[INST].active = 0;
      hstat[INST].pending = 0;
    end else begin
      if (awvalid && awready) begin
        check_burst("write", awid, awaddr, awlen, awsize, awburst);
        class_active[awid[1:0]]++;
        req = '{awid, awaddr, awlen, awsize, awburst, 0};
        aw_q.push_back(req);
        hstat[INST].wr_bursts++;
      end
      if (wvalid && wready) begin
        beat = '{wdata, wstrb, wlast};
        w_q.push_back(beat);
      end
      if (arvalid && arready) begin
        check_burst("read", arid, araddr, arlen, arsize, arburst);
        class_active[arid[1:0]]++;
        req = '{arid, araddr, arlen, arsize, arburst, due_cycle()};
        r_pend[arid].push_back(req);
        hstat[INST].rd_bursts++;
      end

      while (aw_q.size() > 0 && w_q.size() > 0) begin
        beat = w_q.pop_front();
        write_beat(aw_q[0], beat, w_beat);
        if (w_beat == int'(aw_q[0].len)) begin
          req = aw_q.pop_front();
          req.due = due_cycle();
          b_pend[req.id].push_back(req);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      hstat[INST].pending = pending();
      awready <= (pick(100) < hcfg[INST].ready_pct) && !hold_aw;
      wready  <= (pick(100) < hcfg[INST].ready_pct);
      arready <= (pick(100) < hcfg[INST].ready_pct) && !hold_ar;
    end
  end

  // Write responses
  always @(posedge clk) begin
    int id;
    if (!rst_n) begin
      bvalid <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        void'(b_pend[bid].pop_front());
        class_active[bid[1:0]]--;
        hstat[INST].active--;
      end
      if (!bvalid || bready) begin
        id = pick_ready(1'b0);
        if (id >= 0) begin
          bvalid <= 1'b1;
          bid <= 4'(id);
          bresp <= RESP_OKAY;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // Read data, one burst at a time
  always @(posedge clk) begin
    int id;
    if (!rst_n) begin
      rvalid <= 1'b0;
      r_busy = 1'b0;
      r_beat = 0;
    end else begin
      if (rvalid && rready) begin
        hstat[INST].rd_bytes += longint'(1) << r_cur.size;
        if (r_beat == int'(r_cur.len)) begin
          void'(r_pend[r_cur.id].pop_front());
          r_busy = 1'b0;
          class_active[r_cur.id[1:0]]--;
          hstat[INST].active--;
        end else begin
          r_beat++;
        end
      end
      if (!rvalid || rready) begin
        if (!r_busy) begin
          id = pick_ready(1'b1);
          if (id >= 0) begin
            r_cur  = r_pend[id][0];
            r_beat = 0;
            r_busy = 1'b1;
          end
        end
        if (r_busy && !(hcfg[INST].rgap_pct > 0 && pick(100) < hcfg[INST].rgap_pct)) begin
          rvalid <= 1'b1;
          rid <= r_cur.id;
          rdata <= read_beat(r_cur, r_beat);
          rresp <= beat_code(r_cur, r_beat);
          rlast <= (r_beat == int'(r_cur.len));
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  function automatic bit same_known(bit [511:0] a, bit [511:0] b, bit [63:0] unknown);
    for (int i = 0; i < 64; i++) if (!unknown[i] && a[8*i+:8] != b[8*i+:8]) return 1'b0;
    return 1'b1;
  endfunction

  // Compare the memory with the reference model's expected contents
  function automatic int compare_memory();
    int bad = 0;
    foreach (mem[line]) begin
      bit [511:0] expected;
      bit [ 63:0] unknown;
      int first_byte, count;
      expected = exp_line(INST, {line, 6'h0});
      unknown  = unknown_bytes(INST, {line, 6'h0});
      for (int b = 0; b < 64; b++) if (unknown[b]) expected[8*b+:8] = mem[line][8*b+:8];
      if (mem[line] != expected) begin
        bad++;
        count = 0;
        first_byte = -1;
        for (int b = 0; b < 64; b++) begin
          if (mem[line][8*b+:8] != expected[8*b+:8]) begin
            count++;
            if (first_byte < 0) first_byte = b;
          end
        end
        if (bad <= 8)
          fail($sformatf(
               "HBM %0d: line %h differs from the reference model in %0d bytes from byte %0d (%h, expected %h)",
               INST,
               {
                 line, 6'h0
               },
               count,
               first_byte,
               mem[line][8*first_byte+:8],
               expected[8*first_byte+:8]
               ));
      end
    end
    foreach (exp_mem[key]) begin
      if (int'(key[42]) == INST && !mem.exists(
              key[41:0]
          ) && !same_known(
              exp_mem[key], pattern_line(INST, key[41:0]), unknown_bytes(INST, {key[41:0], 6'h0})
          )) begin
        bad++;
        if (bad <= 8)
          fail($sformatf(
               "HBM %0d: line %h was written by a requester and never reached HBM",
               INST,
               {
                 key[41:0], 6'h0
               }
               ));
      end
    end
    return bad;
  endfunction

  // Write beats taken ahead of their AW
  function automatic int beats_ahead();
    return w_q.size();
  endfunction

  // Read bursts of one class taken and not yet answered
  function automatic int reads_held(int class_value);
    int sum = 0;
    for (int i = 0; i < NUM_HBM_ID; i++) if (i % 4 == class_value) sum += r_pend[i].size();
    return sum;
  endfunction

  function automatic int pending();
    int sum = aw_q.size() + w_q.size();
    for (int i = 0; i < NUM_HBM_ID; i++) sum += b_pend[i].size() + r_pend[i].size();
    return sum;
  endfunction

endmodule
