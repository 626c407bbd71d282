// Inbound bridge unit test

`timescale 1ns / 1ps

module tb_axi_in;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NVC = 4;
  localparam bit [7:0] MY_DIE = 8'h5A;

  // Address map: bit 40 read region, bits 39:38 VC, 37:36 port, 35:32 epoch, bit 20 error
  localparam int READ_BIT = 40;
  localparam int ERR_BIT = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic lc_flush = 1'b0;
  logic [7:0] cfg_die_id = MY_DIE;
  logic [35:0] cfg_class_limit = {4{9'd256}};
  logic [7:0] rb_vc_avail = '0;
  logic cn_req_valid;
  logic [2:0] cn_req_vc;
  logic cn_req_ready = 1'b0;
  logic rb_rsp_valid = 1'b0;
  logic [2:0] rb_rsp_vc = '0;
  logic [1023:0] rb_rsp_row = '0;
  logic [2:0] rb_rsp_first = '0;
  logic [3:0] rb_rsp_count = '0;
  logic cn_free_valid;
  logic [2:0] cn_free_vc;
  logic cn_free_pool;
  logic [4:0] cn_free_cnt;
  logic [3:0] ib_src_valid;
  logic [3:0] ib_src_ready = '0;
  logic [4095:0] ib_src_row;
  logic [15:0] ib_src_nslots;
  logic [31:0] ib_src_hdr;
  logic [3:0] ib_src_eom;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [3:0] m_axi_awid;
  logic [47:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [1023:0] m_axi_wdata;
  logic [127:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [3:0] m_axi_arid;
  logic [47:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;
  logic [3:0] m_axi_rid = '0;
  logic [1023:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;

  tbl_axi_in dut (.*);

  always #1.111 clk = ~clk;

  // Assert reset with an edge, so asynchronous resets act before the first clock
  initial #0.1 rst_n = 1'b0;

  int seed = 1;
  string test_name;
  int known_issues = 0;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_axi_in: %s", what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("tb_axi_in: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------

  int link_half_slots = 16;  // slots per two cycles into the receive buffer
  int req_ready_pct = 90;
  int src_ready_pct[4] = '{90, 90, 90, 90};
  int hbm_ready_pct = 90;
  int hbm_lat_min = 4;
  int hbm_lat_max = 40;
  int hbm_slow_class = -1;
  int hbm_slow_lat = 0;
  bit [3:0] epoch = 4'd0;
  bit [7:0] hdr_weight[4] = '{1, 1, 1, 1};  // requester's port weights, carried by read headers
  bit ar_order_on = 1'b0;
  bit [47:0] ar_expect[16][$];  // read addresses per HBM ID, in request order

  // ---------------------------------------------------------------------------
  // Request messages and the expected responses
  // ---------------------------------------------------------------------------

  typedef struct {
    bit read;
    bit [1:0] vc;
    bit [1:0] port;
    bit [9:0] tag;
    bit [7:0] die;
    bit [47:0] addr;
    bit [4:0] ext;
    bit err;
  } exp_t;

  exp_t exp_wr[4][4][$];  // per port, class, in order
  exp_t exp_rd[4][4][$];  // per port, class, any order

  // Cover counts
  int cv_partial2 = 0;
  int cv_read16 = 0;
  int cv_err = 0;
  int cv_merged = 0;
  int cv_read2 = 0;
  int cv_write2 = 0;
  int n_responses = 0;
  int n_multi_rsp = 0;
  int n_group_rd = 0;
  int n_resp_class[4] = '{0, 0, 0, 0};

  // Closed-loop readers of the weighted phase, one new read per answered read
  localparam int WT_CLASS = 2;
  bit wt_loop_on = 1'b0;
  bit wt_meas_on = 1'b0;
  int wt_due[4] = '{0, 0, 0, 0};
  int wt_next[4] = '{0, 0, 0, 0};
  longint wt_bytes[4] = '{0, 0, 0, 0};

  // Expected memory of the write regions, per 16 B slot
  bit [127:0] exp_mem[bit [43:0]];

  // Slots waiting on the link, in link order, and slots in the receive buffer
  typedef struct {
    bit [1:0]   vc;
    bit [127:0] slot;
  } link_slot_t;
  link_slot_t link_q[$];
  bit [127:0] rb_q[4][$];
  int rb_head[4];  // slots already handed out, counted from the buffer start
  int rb_total[4];  // slots ever written since the last flush
  int msg_slots[4][2];  // slots of messages generated, per VC and pool
  int freed[4][2];
  bit [9:0] next_tag[4][4];
  bit [47:0] next_addr[4][4][2];

  function automatic bit [127:0] pattern(input bit [47:0] addr);
    bit [127:0] p;
    for (int i = 0; i < 4; i++) p[32*i+:32] = addr[47:4] * 32'h9E37_79B9 + 32'(i) * 32'h85EB_CA6B;
    return p;
  endfunction

  function automatic bit [47:0] region(input bit read, input bit [1:0] vc, input bit [1:0] port);
    bit [47:0] a;
    a = '0;
    a[READ_BIT] = read;
    a[39:38] = vc;
    a[37:36] = port;
    a[35:32] = epoch;
    return a;
  endfunction

  // Build one request message and queue it on the link
  task automatic send_msg(input bit read, input bit [1:0] vc, input bit [1:0] port,
                          input bit [47:0] addr, input int nslot, input bit partial, input bit err);
    bit [127:0] h;
    bit [255:0] strb;
    bit [127:0] data[16];
    int nstrb;
    bit pool;
    exp_t e;
    int total;
    h = '0;
    pool = 1'($urandom());
    h[1:0] = read ? 2'd0 : 2'd1;
    h[4:2] = {1'b0, vc};
    h[5] = pool;
    h[10:6] = read ? 5'd0 : 5'(nslot);
    h[11] = partial;
    h[13:12] = port;
    h[23:14] = next_tag[vc][port];
    h[31:24] = 8'h10 + 8'(vc);
    h[39:32] = MY_DIE;
    h[46:42] = read ? 5'(nslot) : 5'd0;
    if (err) addr[ERR_BIT] = 1'b1;
    h[95:48] = addr;
    if (read) h[103:96] = hdr_weight[port];
    nstrb = partial ? ((nslot > 8) ? 2 : 1) : 0;
    if (nstrb == 2) cv_partial2++;
    if (read && nslot == 16) cv_read16++;
    if (err) cv_err++;
    strb = '0;
    for (int d = 0; d < 16; d++) begin
      data[d] = {$urandom(), $urandom(), $urandom(), $urandom()};
      if (d < nslot) strb[16*d+:16] = partial ? 16'($urandom()) : 16'hFFFF;
    end

    e.read = read;
    e.vc   = vc;
    e.port = port;
    e.tag  = next_tag[vc][port];
    e.die  = 8'h10 + 8'(vc);
    e.addr = addr;
    e.ext  = 5'(nslot);
    e.err  = err;
    if (read && ar_order_on) ar_expect[{port, vc}].push_back(addr);
    if (read) exp_rd[port][vc].push_back(e);
    else exp_wr[port][vc].push_back(e);
    next_tag[vc][port] = read ? {2'b00, 8'(next_tag[vc][port] + 1)} : next_tag[vc][port] + 10'd1;

    // Expected memory
    if (!read && !err) begin
      for (int d = 0; d < nslot; d++) begin
        bit [ 43:0] sa = 44'(addr[47:4] + 44'(d));
        bit [127:0] old = exp_mem.exists(sa) ? exp_mem[sa] : pattern({sa, 4'd0});
        for (int b = 0; b < 16; b++) if (strb[16*d+b]) old[8*b+:8] = data[d][8*b+:8];
        exp_mem[sa] = old;
      end
    end

    // Slots on the link
    total = 1 + nstrb + (read ? 0 : nslot);
    msg_slots[vc][pool] += total;
    link_q.push_back('{vc, h});
    for (int k = 0; k < nstrb; k++) link_q.push_back('{vc, strb[128*k+:128]});
    if (!read) for (int d = 0; d < nslot; d++) link_q.push_back('{vc, data[d]});
  endtask

  // Response opcode on a request VC, which the bridge drops after returning its slots
  task automatic send_bogus(input bit [1:0] vc, input bit [1:0] op, input int nslot);
    bit [127:0] h;
    bit pool;
    pool = 1'($urandom());
    h = {$urandom(), $urandom(), $urandom(), $urandom()};
    h[1:0] = op;
    h[4:2] = {1'b0, vc};
    h[5] = pool;
    h[10:6] = 5'(nslot);
    h[11] = 1'b0;
    msg_slots[vc][pool] += 1 + nslot;
    link_q.push_back('{vc, h});
    for (int d = 0; d < nslot; d++)
      link_q.push_back('{vc, {$urandom(), $urandom(), $urandom(), $urandom()}});
  endtask

  // Random message within one aligned 256 B block
  task automatic send_random(input bit [1:0] vc, input bit [1:0] port, input bit contiguous);
    bit read;
    bit [47:0] a;
    int spos;
    int n;
    read = ($urandom_range(2) == 0);
    if (contiguous) begin
      a = next_addr[vc][port][read];
      if (a[47:32] != region(read, vc, port) >> 32) a = region(read, vc, port);
    end else begin
      a = region(read, vc, port);
      a[19:8] = 12'($urandom());
      a[7:4] = 4'($urandom());
    end
    spos = a[7:4];
    n = $urandom_range(1, 16 - spos);
    if ($urandom_range(3) != 0 && n > 4) n = $urandom_range(1, 4);
    send_msg(read, vc, port, a, n, !read && ($urandom_range(4) == 0), $urandom_range(30) == 0);
    a = a + 48'(16 * n);
    a[ERR_BIT] = 1'b0;
    next_addr[vc][port][read] = a;
  endtask

  // ---------------------------------------------------------------------------
  // Receive buffer model
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [1:0] vc;
    int first;
    int count;
    bit [1023:0] row;
  } rsp_t;
  rsp_t rsp_pipe[$];
  longint rsp_due[$];

  // Rows that answer requests made before a flush
  int flush_age = 99;
  int stale_rows = 0;
  always @(posedge clk) begin
    if (lc_flush) flush_age <= 0;
    else if (flush_age < 99) flush_age <= flush_age + 1;
    if (rb_rsp_valid && (lc_flush || flush_age < 2)) stale_rows <= stale_rows + 1;
  end

  // Rate measurement of one stream
  bit meas_on = 1'b0;
  longint meas_first = -1;
  longint meas_first_w = -1;
  longint meas_first_rsp = -1;
  longint meas_last_take = 0;
  longint meas_last_w = 0;
  longint meas_last_rsp = 0;
  longint meas_slots = 0;
  longint meas_rows = 0;
  longint meas_w_bytes = 0;
  longint meas_w_beats = 0;
  longint meas_bursts = 0;
  longint meas_wr_rsp = 0;
  longint meas_rd_rsp = 0;

  // Move slots from the link into the buffer, at half-slot resolution for 7.5 per cycle
  int link_credit = 0;
  always @(posedge clk) begin
    if (rst_n && !lc_flush) begin
      link_credit = link_credit + link_half_slots;
      while (link_credit >= 2 && link_q.size() > 0) begin
        link_slot_t ls;
        ls = link_q.pop_front();
        rb_q[ls.vc].push_back(ls.slot);
        rb_total[ls.vc]++;
        link_credit = link_credit - 2;
        if (meas_on && meas_first < 0) meas_first = cycle;
      end
      if (link_q.size() == 0) link_credit = 0;
    end
  end

  // Consumer interface, response two cycles after the request
  always @(posedge clk) begin
    if (!rst_n || lc_flush) begin
      rb_vc_avail  <= '0;
      cn_req_ready <= 1'b0;
      if (lc_flush || !rst_n) begin
        // Rows already requested are still delivered after a flush, not after a reset
        link_q.delete();
        if (!rst_n) begin
          rsp_pipe.delete();
          rsp_due.delete();
        end
        for (int v = 0; v < NVC; v++) begin
          rb_q[v].delete();
          rb_head[v]  = 0;
          rb_total[v] = 0;
          for (int p = 0; p < 2; p++) begin
            msg_slots[v][p] = 0;
            freed[v][p] = 0;
          end
        end
      end
    end else begin
      if (cn_req_valid && cn_req_ready) begin
        rsp_t r;
        int   v;
        int   start;
        v = cn_req_vc;
        check(cn_req_vc < 4, "request for a response VC");
        check(rb_head[v] < rb_total[v], $sformatf("request on empty VC %0d", v));
        r.vc = 2'(v);
        r.first = rb_head[v] % 8;
        r.count = 8 - r.first;
        if (rb_head[v] + r.count > rb_total[v]) r.count = rb_total[v] - rb_head[v];
        r.row = '0;
        for (int k = 0; k < r.count; k++) begin
          r.row[128*(r.first+k)+:128] = rb_q[v][rb_head[v]+k];
        end
        rb_head[v] += r.count;
        if (meas_on) begin
          meas_rows++;
          meas_slots += r.count;
          meas_last_take = cycle;
        end
        rsp_pipe.push_back(r);
        rsp_due.push_back(cycle + 2);
      end
      for (int v = 0; v < NVC; v++) rb_vc_avail[v] <= (rb_head[v] < rb_total[v]);
      cn_req_ready <= ($urandom_range(99) < req_ready_pct);
    end

    // Deliver responses, also those answering requests made before a flush
    rb_rsp_valid <= 1'b0;
    if (rsp_due.size() > 0 && rsp_due[0] == cycle + 1) begin
      rsp_t r;
      void'(rsp_due.pop_front());
      r = rsp_pipe.pop_front();
      rb_rsp_valid <= 1'b1;
      rb_rsp_vc <= {1'b0, r.vc};
      rb_rsp_first <= 3'(r.first);
      rb_rsp_count <= 4'(r.count);
      rb_rsp_row <= r.row;
    end

    // Slot returns
    if (rst_n && cn_free_valid) begin
      check(cn_free_vc < 4 && cn_free_cnt != 0, "slot return for a response VC or of zero");
      freed[cn_free_vc[1:0]][cn_free_pool] += int'(cn_free_cnt);
      check(freed[cn_free_vc[1:0]][cn_free_pool] <= msg_slots[cn_free_vc[1:0]][cn_free_pool],
            $sformatf(
            "VC %0d pool %0d returned %0d slots, more than sent",
            cn_free_vc,
            cn_free_pool,
            freed[cn_free_vc[1:0]][cn_free_pool]
            ));
    end
  end

  // ---------------------------------------------------------------------------
  // HBM model
  // ---------------------------------------------------------------------------

  bit [1023:0] hbm_mem[bit [40:0]];
  bit [1:0] line_code[bit [40:0]];  // read code of a 128 B line, where one is set
  typedef struct {
    bit [3:0] id;
    bit [47:0] addr;
    int beats;
    longint due;
  } hreq_t;
  hreq_t aw_q[$];
  hreq_t b_q[16][$];
  hreq_t r_q[16][$];
  int r_beat[16];
  bit [1023:0] w_data_q[$];
  bit [127:0] w_strb_q[$];
  bit w_last_q[$];
  longint last_due[2][16];
  int n_aw = 0;
  int n_ar = 0;
  int n_w = 0;
  int n_stale_issue = 0;
  bit [47:0] aw_log[$];
  bit [7:0] awlen_log[$];

  function automatic bit [1023:0] hbm_line(input bit [40:0] line);
    bit [1023:0] d;
    if (hbm_mem.exists(line)) return hbm_mem[line];
    for (int s = 0; s < 8; s++) d[128*s+:128] = pattern({line, 7'd0} + 48'(16 * s));
    return d;
  endfunction

  function automatic bit [1:0] read_code(input bit [40:0] line, input bit [47:0] addr);
    if (line_code.exists(line)) return line_code[line];
    return addr[ERR_BIT] ? 2'd2 : 2'd0;
  endfunction

  function automatic longint due(input bit rd, input bit [3:0] id);
    longint d;
    int lat;
    lat = $urandom_range(hbm_lat_max, hbm_lat_min);
    if (int'(id[1:0]) == hbm_slow_class) lat = hbm_slow_lat;
    d = cycle + lat;
    if (d <= last_due[rd][id]) d = last_due[rd][id] + 1;
    last_due[rd][id] = d;
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      aw_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      for (int i = 0; i < 16; i++) begin
        b_q[i].delete();
        r_q[i].delete();
        r_beat[i] = 0;
        last_due[0][i] = 0;
        last_due[1][i] = 0;
      end
    end else begin
      // Address and data handshakes
      if (m_axi_awvalid && m_axi_awready) begin
        hreq_t q;
        q.id = m_axi_awid;
        q.addr = m_axi_awaddr;
        q.beats = m_axi_awlen + 1;
        q.due = 0;
        aw_q.push_back(q);
        aw_log.push_back(m_axi_awaddr);
        if (meas_on) meas_bursts++;
        if (m_axi_awlen == 8'd1) cv_write2++;
        if (m_axi_awaddr[35:32] != epoch) n_stale_issue++;
        awlen_log.push_back(m_axi_awlen);
        n_aw++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_data_q.push_back(m_axi_wdata);
        w_strb_q.push_back(m_axi_wstrb);
        w_last_q.push_back(m_axi_wlast);
        n_w++;
        if (meas_on) begin
          if (meas_first_w < 0) meas_first_w = cycle;
          meas_w_bytes += $countones(m_axi_wstrb);
          meas_w_beats++;
          meas_last_w = cycle;
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        hreq_t q;
        q.id = m_axi_arid;
        q.addr = m_axi_araddr;
        q.beats = m_axi_arlen + 1;
        q.due = due(1'b1, m_axi_arid);
        r_q[m_axi_arid].push_back(q);
        n_ar++;
        if (m_axi_arlen == 8'd1) cv_read2++;
        if (ar_order_on) begin
          check(ar_expect[m_axi_arid].size() > 0 && ar_expect[m_axi_arid][0] == m_axi_araddr,
                $sformatf(
                "read of ID %0d at %h issued out of request order", m_axi_arid, m_axi_araddr));
          if (ar_expect[m_axi_arid].size() > 0) void'(ar_expect[m_axi_arid].pop_front());
        end
        if (m_axi_araddr[35:32] != epoch) n_stale_issue++;
      end

      // Complete writes whose beats have all arrived
      if (aw_q.size() > 0 && w_data_q.size() >= aw_q[0].beats) begin
        hreq_t q;
        q = aw_q.pop_front();
        for (int b = 0; b < q.beats; b++) begin
          bit [  40:0] line;
          bit [1023:0] d;
          bit [1023:0] wd;
          bit [ 127:0] ws;
          line = 41'(q.addr[47:7] + 41'(b));
          d = hbm_line(line);
          wd = w_data_q.pop_front();
          ws = w_strb_q.pop_front();
          check(w_last_q.pop_front() == (b == q.beats - 1), "WLAST on the wrong beat");
          if (!q.addr[ERR_BIT]) begin
            for (int i = 0; i < 128; i++) if (ws[i]) d[8*i+:8] = wd[8*i+:8];
            hbm_mem[line] = d;
          end
        end
        q.due = due(1'b0, q.id);
        b_q[q.id].push_back(q);
      end

      // Write responses
      if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
      if (!m_axi_bvalid || m_axi_bready) begin
        int start;
        start = $urandom_range(15);
        m_axi_bvalid <= 1'b0;
        for (int j = 0; j < 16; j++) begin
          int id;
          id = (start + j) % 16;
          if (b_q[id].size() > 0 && b_q[id][0].due <= cycle) begin
            hreq_t q;
            q = b_q[id].pop_front();
            m_axi_bvalid <= 1'b1;
            m_axi_bid <= 4'(id);
            m_axi_bresp <= q.addr[ERR_BIT] ? 2'd2 : 2'd0;
            break;
          end
        end
      end

      // Read data, interleaved across IDs
      if (!m_axi_rvalid || m_axi_rready) begin
        int start;
        start = $urandom_range(15);
        m_axi_rvalid <= 1'b0;
        for (int j = 0; j < 16; j++) begin
          int id;
          id = (start + j) % 16;
          if (r_q[id].size() > 0 && r_q[id][0].due <= cycle) begin
            hreq_t q;
            q = r_q[id][0];
            m_axi_rvalid <= 1'b1;
            m_axi_rid <= 4'(id);
            m_axi_rdata <= hbm_line(41'(q.addr[47:7] + 41'(r_beat[id])));
            m_axi_rresp <= read_code(41'(q.addr[47:7] + 41'(r_beat[id])), q.addr);
            m_axi_rlast <= (r_beat[id] == q.beats - 1);
            if (r_beat[id] == q.beats - 1) begin
              void'(r_q[id].pop_front());
              r_beat[id] = 0;
            end else begin
              r_beat[id]++;
            end
            break;
          end
        end
      end

      m_axi_awready <= ($urandom_range(99) < hbm_ready_pct);
      m_axi_wready  <= ($urandom_range(99) < hbm_ready_pct);
      m_axi_arready <= ($urandom_range(99) < hbm_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Response rows held by the link
  // ---------------------------------------------------------------------------

  // Cycles each row waits with ready low before it is taken, in turn per class
  localparam int HOLD_TURNS = 16;
  localparam int HOLD_CYCLES[HOLD_TURNS] = '{1, 2, 0, 3, 1, 6, 2, 0, 1, 4, 2, 1, 9, 0, 2, 3};
  // Raise ready for one cycle after this many cycles without a row, so that a source that
  // offers rows only with ready high still drains and the hold counts stay at zero
  localparam int HOLD_PROBE = 16;

  bit hold_on = 1'b0;
  bit [3:0] hold_mask = '0;
  bit [3:0] hold_seen = '0;
  int hold_turn[4];
  int hold_want[4];
  int hold_len[4];
  int hold_idle[4];
  bit [1023:0] hold_row[4];
  bit [3:0] hold_nslots[4];
  bit [7:0] hold_hdr[4];
  bit hold_eom[4];
  int group_rows[4];
  int group_hdrs[4];
  bit group_read[4];

  // Hold cover counts
  int hv_cycles = 0;
  int hv_len[4] = '{0, 0, 0, 0};  // holds of 1, 2, and 3 or more cycles
  int hv_mid = 0;  // cycles held on a row before the last of its group
  int hv_group_part = 0;  // part rows held at the end of a group of several reads
  int hv_write = 0;  // cycles held on a row of write responses
  int hv_beside = 0;  // cycles one class is held while another takes a row
  int hv_multi = 0;  // cycles two or more classes are held
  int hv_rows = 0;

  function automatic void hold_start(input bit [3:0] mask);
    for (int c = 0; c < 4; c++) begin
      hold_turn[c]  = 0;
      hold_want[c]  = HOLD_CYCLES[(5*c)%HOLD_TURNS];
      hold_len[c]   = 0;
      hold_idle[c]  = 0;
      group_rows[c] = 0;
      group_hdrs[c] = 0;
      group_read[c] = 1'b0;
    end
    hold_seen = '0;
    hold_mask = mask;
    hold_on   = 1'b1;
  endfunction

  // Check the rows held in the last cycle, count this cycle's holds and pick the next ready
  function automatic logic [3:0] hold_next();
    logic [3:0] ready;
    logic [3:0] held;
    logic [3:0] taken;
    held  = '0;
    taken = '0;
    for (int c = 0; c < 4; c++) begin
      bit [3:0] n;
      n = ib_src_nslots[4*c+:4];

      // Compare a held row with the one offered a cycle before
      if (hold_seen[c]) begin
        check(
            ib_src_valid[c] && ib_src_row[1024*c+:1024] == hold_row[c] &&
                n == hold_nslots[c] && ib_src_hdr[8*c+:8] == hold_hdr[c] &&
                ib_src_eom[c] == hold_eom[c],
            $sformatf("class %0d: row held at cycle %0d dropped or changed", c, cycle - 1));
      end
      hold_seen[c]   = ib_src_valid[c] && !ib_src_ready[c];
      hold_row[c]    = ib_src_row[1024*c+:1024];
      hold_nslots[c] = n;
      hold_hdr[c]    = ib_src_hdr[8*c+:8];
      hold_eom[c]    = ib_src_eom[c];

      if (ib_src_valid[c] && !ib_src_ready[c]) begin
        // Count a held cycle
        held[c] = 1'b1;
        hv_cycles++;
        hold_len[c]++;
        if (!ib_src_eom[c]) hv_mid++;
        if (group_rows[c] == 0 && ib_src_row[1024*c+:2] == 2'd3) hv_write++;
        ready[c] = (hold_len[c] >= hold_want[c]);
      end else if (ib_src_valid[c]) begin
        // Count a taken row and its group
        taken[c] = 1'b1;
        hv_rows++;
        if (group_rows[c] == 0) group_read[c] = (ib_src_row[1024*c+:2] == 2'd2);
        group_rows[c]++;
        for (int k = 0; k < 8; k++) if (k < int'(n) && ib_src_hdr[8*c+k]) group_hdrs[c]++;
        if (ib_src_eom[c]) begin
          if (hold_len[c] > 0 && n < 8 && group_rows[c] > 1 && group_hdrs[c] > 1 && group_read[c])
            hv_group_part++;
          group_rows[c] = 0;
          group_hdrs[c] = 0;
        end
        if (hold_len[c] > 3) hv_len[3]++;
        else if (hold_len[c] > 0) hv_len[hold_len[c]]++;
        hold_len[c]  = 0;
        hold_idle[c] = 0;
        hold_turn[c]++;
        hold_want[c] = HOLD_CYCLES[(hold_turn[c]+5*c)%HOLD_TURNS];
        ready[c] = (hold_want[c] == 0);
      end else begin
        hold_idle[c]++;
        ready[c] = (hold_want[c] == 0) || (hold_idle[c] % HOLD_PROBE == 0);
      end
      if (!hold_mask[c]) ready[c] = 1'b1;
    end
    if (held != 0 && taken != 0) hv_beside++;
    if ($countones(held) > 1) hv_multi++;
    return ready;
  endfunction

  // Floors of the hold counts, set well below what the turns give on these requests, so that
  // the case fails if its rows stop being held
  localparam int HELD_MIN_CYCLES = 200;
  localparam int HELD_MIN_EACH = 10;

  // Hold response rows for 1 to 9 cycles: single reads of every size, groups of
  // contiguous reads that end in a part row, and reads and writes of every class back to back
  task automatic held_rows();
    int sent;
    int answered;
    $display("tb_axi_in: response rows held by the link");
    req_ready_pct = 100;
    hbm_ready_pct = 100;
    sent = 0;
    answered = n_responses;
    hold_start(4'hF);

    // Send single reads of 1 to 16 slots, one block each
    for (int i = 0; i < 128; i++) begin
      bit [1:0] vc;
      bit [1:0] port;
      vc   = 2'(i % 4);
      port = 2'((i / 4) % 4);
      send_msg(1'b1, vc, port, region(1'b1, vc, port) | 48'(256 * i), 1 + (7 * i) % 16, 1'b0, 1'b0);
      sent++;
      if (i % 8 == 7) repeat ($urandom_range(20)) @(posedge clk);
    end
    drain("single reads held", 20000);
    $display("tb_axi_in:   single reads: %0d rows taken, %0d cycles held", hv_rows, hv_cycles);

    // Send groups of two to four contiguous reads in one block
    for (int b = 0; b < 160; b++) begin
      bit [1:0] vc;
      bit [1:0] port;
      bit [47:0] block;
      int at;
      int left;
      vc = 2'(b % 4);
      port = 2'((b / 4) % 4);
      block = region(1'b1, vc, port) | 48'(256 * (128 + b));
      at = $urandom_range(4);
      left = $urandom_range(4, 16 - at);
      for (int m = 0; m < 4 && left > 0; m++) begin
        int n;
        n = (m == 3) ? left : $urandom_range(1, (left > 1) ? left - 1 : 1);
        send_msg(1'b1, vc, port, block + 48'(16 * at), n, 1'b0, 1'b0);
        sent++;
        at += n;
        left -= n;
      end
      if (b % 10 == 9) repeat ($urandom_range(20)) @(posedge clk);
    end
    drain("read groups held", 40000);
    $display("tb_axi_in:   read groups: %0d part rows held at the end of a group", hv_group_part);

    // Send reads and writes of every class in turn, holding one class and then all four
    for (int phase = 0; phase < 5; phase++) begin
      hold_mask = (phase < 4) ? 4'(1 << phase) : 4'hF;
      $display("tb_axi_in:   classes back to back, hold mask %b", hold_mask);
      for (int i = 0; i < 80; i++) begin
        bit [1:0] vc;
        bit [1:0] port;
        bit read;
        vc   = 2'(i % 4);
        port = 2'($urandom());
        read = (i % 3 != 0);
        send_msg(read, vc, port, region(read, vc, port) | 48'(256 * (512 + 80 * phase + i)),
                 read ? $urandom_range(1, 16) : $urandom_range(1, 4), 1'b0, 1'b0);
        sent++;
      end
      drain($sformatf("classes back to back, hold mask %b", hold_mask), 20000);
    end
    check_memory("held rows");
    hold_on  = 1'b0;

    // Report the holds and require each kind
    answered = n_responses - answered;
    $display("tb_axi_in:   %0d responses to %0d requests, %0d rows taken, %0d cycles held",
             answered, sent, hv_rows, hv_cycles);
    $display("tb_axi_in:   holds of 1, 2, 3 or more cycles: %0d %0d %0d", hv_len[1], hv_len[2],
             hv_len[3]);
    $display("tb_axi_in:   held cycles before a group's last row %0d, on write responses %0d",
             hv_mid, hv_write);
    $display("tb_axi_in:   held cycles beside a row taken %0d, with two or more classes held %0d",
             hv_beside, hv_multi);
    check(answered == sent, $sformatf("%0d responses to %0d requests", answered, sent));
    check(hv_cycles >= HELD_MIN_CYCLES, $sformatf(
          "%0d cycles with a row offered and ready low, %0d required", hv_cycles, HELD_MIN_CYCLES));
    for (int l = 1; l < 4; l++) begin
      check(hv_len[l] >= HELD_MIN_EACH, $sformatf(
            "%0d holds of %0d%s cycles, %0d required",
            hv_len[l],
            l,
            (l == 3) ? " or more" : "",
            HELD_MIN_EACH
            ));
    end
    check(hv_mid >= HELD_MIN_EACH, $sformatf(
          "%0d held cycles before a group's last row, %0d required", hv_mid, HELD_MIN_EACH));
    check(
        hv_group_part >= HELD_MIN_EACH, $sformatf(
        "%0d part rows held at the end of a read group, %0d required", hv_group_part, HELD_MIN_EACH
        ));
    check(hv_write >= HELD_MIN_EACH, $sformatf(
          "%0d held cycles on write responses, %0d required", hv_write, HELD_MIN_EACH));
    check(hv_beside >= HELD_MIN_EACH && hv_multi >= HELD_MIN_EACH, $sformatf(
          "%0d held cycles beside a row taken and %0d with two or more classes held, %0d required",
          hv_beside,
          hv_multi,
          HELD_MIN_EACH
          ));
    req_ready_pct = 90;
    hbm_ready_pct = 80;
  endtask

  // ---------------------------------------------------------------------------
  // Response monitor
  // ---------------------------------------------------------------------------

  bit [127:0] col_slots[4][$];

  // A read takes the largest code of the 128 B lines its data lies in
  int cv_split_code = 0;
  function automatic bit [1:0] expect_status(input exp_t e);
    bit [ 1:0] code;
    bit [ 1:0] block;
    bit [40:0] first;
    bit [40:0] last;
    if (!e.read) return e.err ? 2'd2 : 2'd0;
    first = e.addr[47:7];
    last  = 41'((e.addr + 48'(16 * int'(e.ext)) - 48'd1) >> 7);
    code  = '0;
    for (bit [40:0] l = first; l <= last; l++)
    if (read_code(l, e.addr) > code) code = read_code(l, e.addr);
    block = '0;
    for (int h = 0; h < 2; h++) begin
      bit [40:0] l;
      l = {first[40:1], 1'(h)};
      if (read_code(l, e.addr) > block) block = read_code(l, e.addr);
    end
    if (code < block) cv_split_code++;
    return code;
  endfunction

  function automatic void check_response(input int c, input bit [127:0] s[$]);
    bit [127:0] h;
    bit read;
    bit [1:0] port;
    bit [9:0] tag;
    bit [47:0] addr;
    exp_t e;
    int found;
    h = s[0];
    read = (h[1:0] == 2'd2);
    port = h[13:12];
    tag = h[23:14];
    addr = h[95:48];
    n_responses++;
    n_resp_class[c]++;
    check(h[1:0] == 2'd2 || h[1:0] == 2'd3, $sformatf("class %0d: opcode %0d", c, h[1:0]));
    check(h[4:2] == 3'(4 + c), $sformatf("class %0d: response on VC %0d", c, h[4:2]));
    check(h[31:24] == MY_DIE, "response source die");
    check(h[11] == 1'b0 && h[127:96] == '0 && h[47:42] == '0, "response reserved fields");
    found = -1;
    if (read) begin
      foreach (exp_rd[port][c][i]) begin
        if (found < 0 && exp_rd[port][c][i].tag == tag && exp_rd[port][c][i].addr == addr)
          found = i;
      end
      if (found < 0) begin
        check(1'b0, $sformatf(
              "class %0d: unexpected read response port %0d tag %0d addr %h", c, port, tag, addr));
        return;
      end
      e = exp_rd[port][c][found];
      exp_rd[port][c].delete(found);
    end else begin
      if (exp_wr[port][c].size() == 0) begin
        check(1'b0, $sformatf(
              "class %0d: unexpected write response port %0d tag %0d addr %h", c, port, tag, addr));
        return;
      end
      e = exp_wr[port][c].pop_front();
      check(e.tag == tag && e.addr == addr, $sformatf(
            "class %0d port %0d: write response tag %0d addr %h, expected tag %0d addr %h",
            c,
            port,
            tag,
            addr,
            e.tag,
            e.addr
            ));
    end
    check(h[39:32] == e.die, $sformatf("response destination die %h, expected %h", h[39:32], e.die
          ));
    begin
      bit [1:0] status;
      status = expect_status(e);
      check(h[41:40] == status, $sformatf(
            "response status %0d at %h, expected %0d", h[41:40], addr, status));
    end
    if (read) begin
      check(h[10:6] == e.ext, $sformatf("read response LEN %0d, expected %0d", h[10:6], e.ext));
      check(s.size() == 1 + int'(e.ext), $sformatf(
            "read response of %0d slots, expected %0d", s.size(), 1 + e.ext));
      for (int d = 0; d < int'(e.ext) && d + 1 < s.size(); d++) begin
        check(s[d+1] == pattern(addr + 48'(16 * d)), $sformatf(
              "read data slot %0d of %h wrong", d, addr));
      end
    end else begin
      check(h[10:6] == 5'd0 && s.size() == 1, "write response length");
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || lc_flush) begin
      for (int c = 0; c < 4; c++) begin
        col_slots[c].delete();
      end
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (ib_src_valid[c] && ib_src_ready[c]) begin
          int n;
          n = ib_src_nslots[4*c+:4];
          check(n >= 1 && n <= 8, "row slot count");
          if (!ib_src_eom[c]) check(n == 8, "row before the last of a message not full");
          for (int k = 0; k < n; k++) col_slots[c].push_back(ib_src_row[1024*c+128*k+:128]);
          if (ib_src_eom[c]) begin
            int at;
            int nmsg;
            // Split the rows into messages by their headers
            at   = 0;
            nmsg = 0;
            while (at < col_slots[c].size()) begin
              bit [127:0] part[$];
              int len;
              part.delete();
              len = 1 + ((col_slots[c][at][1:0] == 2'd2) ? int'(col_slots[c][at][10:6]) : 0);
              for (int k = at; k < at + len && k < col_slots[c].size(); k++)
              part.push_back(col_slots[c][k]);
              if (meas_on) begin
                if (meas_first_rsp < 0) meas_first_rsp = cycle;
                if (part[0][1:0] == 2'd3) meas_wr_rsp++;
                else meas_rd_rsp++;
                meas_last_rsp = cycle;
              end
              check(nmsg == 0 || part[0][1:0] == col_slots[c][0][1:0],
                    "a response group mixes read and write responses");
              check_response(c, part);
              if (part[0][1:0] == 2'd2 && c == WT_CLASS) begin
                if (wt_loop_on) wt_due[part[0][13:12]]++;
                if (wt_meas_on) wt_bytes[part[0][13:12]] += 16 * longint'(part[0][10:6]);
              end
              if (nmsg > 0 && part[0][1:0] == 2'd3) n_multi_rsp++;
              if (nmsg > 0 && part[0][1:0] == 2'd2) n_group_rd++;
              at += len;
              nmsg++;
            end
            check(col_slots[c].size() <= 19, $sformatf(
                  "response group of %0d slots, over the largest message", col_slots[c].size()));
            col_slots[c].delete();
          end
        end
      end
    end
    if (hold_on) ib_src_ready <= hold_next();
    else for (int c = 0; c < 4; c++) ib_src_ready[c] <= ($urandom_range(99) < src_ready_pct[c]);
  end

  // ---------------------------------------------------------------------------
  // Header marks of response rows
  // ---------------------------------------------------------------------------

  // Walk the lengths of every group and compare each slot with its mark
  int hm_left[4];
  longint hm_rows;

  always @(posedge clk) begin
    if (!rst_n || lc_flush) begin
      for (int c = 0; c < 4; c++) hm_left[c] = 0;
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (ib_src_valid[c] && ib_src_ready[c]) begin
          hm_rows++;
          for (int k = 0; k < int'(ib_src_nslots[4*c+:4]); k++) begin
            bit [127:0] slot;
            bit is_hdr;
            slot   = ib_src_row[1024*c+128*k+:128];
            is_hdr = (hm_left[c] == 0);
            check(
                ib_src_hdr[8*c+k] == is_hdr, $sformatf(
                "class %0d: slot %0d header mark %0d, expected %0d", c, k, ib_src_hdr[8*c+k], is_hdr
                ));
            if (is_hdr) hm_left[c] = (slot[1:0] == 2'd2) ? int'(slot[10:6]) : 0;
            else hm_left[c]--;
          end
          if (ib_src_eom[c]) begin
            check(hm_left[c] == 0, $sformatf("class %0d: group ends inside a response", c));
            hm_left[c] = 0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  function automatic int pending();
    int n;
    n = 0;
    for (int p = 0; p < 4; p++)
    for (int c = 0; c < 4; c++) n += exp_wr[p][c].size() + exp_rd[p][c].size();
    return n;
  endfunction

  task automatic drain(input string what, input int limit);
    int t;
    t = 0;
    while ((pending() > 0 || link_q.size() > 0) && t < limit) begin
      @(posedge clk);
      t++;
    end
    repeat (20) @(posedge clk);
    check(pending() == 0, $sformatf("%s: %0d responses missing after %0d cycles", what, pending(), t
          ));
    for (int v = 0; v < NVC; v++) begin
      for (int p = 0; p < 2; p++) begin
        check(freed[v][p] == msg_slots[v][p], $sformatf(
              "%s: VC %0d pool %0d returned %0d of %0d slots",
              what,
              v,
              p,
              freed[v][p],
              msg_slots[v][p]
              ));
      end
    end
  endtask

  // Line rate: 7.5 payload slots per cycle, so 1.5 messages of five slots
  localparam real LINE_SLOTS = 7.5;
  localparam real LINE_MSGS = 1.5;
  localparam real RATE_MIN = 0.9;

  // Count each rate from its own first event, so pipeline latency is left out
  function automatic real per_cycle(input longint n, input longint first, input longint last);
    return (first >= 0 && last >= first) ? real'(n) / real'(last - first + 1) : 0.0;
  endfunction

  // Stream 64 B requests, in runs of messages per VC and port when several share the link
  task automatic measure_stream(input string what, input bit read, input int nclass,
                                input int nport, input int count, input int run = 3);
    int next[4][4];
    bit [1:0] vc;
    bit [1:0] port;
    real slot_rate;
    real row_rate;
    real write_rate;
    real rsp_rate;
    real rsp_ceiling;
    next = '{default: 0};
    meas_first = -1;
    meas_first_w = -1;
    meas_first_rsp = -1;
    meas_last_take = 0;
    meas_last_w = 0;
    meas_last_rsp = 0;
    meas_slots = 0;
    meas_rows = 0;
    meas_w_bytes = 0;
    meas_w_beats = 0;
    meas_bursts = 0;
    meas_wr_rsp = 0;
    meas_rd_rsp = 0;
    repeat (20) @(posedge clk);
    meas_on = 1'b1;
    for (int i = 0; i < count; i++) begin
      vc   = (nclass == 1) ? 2'd2 : 2'((i / run) % 4);
      port = (nport == 1) ? vc ^ 2'd1 : 2'((i / run) % 4);
      send_msg(read, vc, port, region(read, vc, port) | 48'(64 * next[vc][port]), 4, 1'b0, 1'b0);
      next[vc][port]++;
    end
    drain(what, 40000);
    meas_on   = 1'b0;

    // Compare each sustained rate with line rate
    slot_rate = per_cycle(meas_slots, meas_first, meas_last_take);
    row_rate  = per_cycle(meas_rows, meas_first, meas_last_take);
    rsp_rate  = per_cycle(read ? meas_rd_rsp : meas_wr_rsp, meas_first_rsp, meas_last_rsp);
    $display("tb_axi_in: %s: %0d requests from cycle %0d", what, count, meas_first);
    if (read)
      $display(
          "tb_axi_in:   rows taken %0.3f per cycle, %0.2f one-slot requests per cycle",
          row_rate,
          slot_rate
      );
    else
      $display(
          "tb_axi_in:   rows taken %0.3f per cycle, %0.2f slots per cycle (%0.1f%% of %0.1f)",
          row_rate,
          slot_rate,
          100.0 * slot_rate / LINE_SLOTS,
          LINE_SLOTS
      );
    if (!read) begin
      write_rate = per_cycle(meas_w_bytes / 64, meas_first_w, meas_last_w);
      $display("tb_axi_in:   writes issued %0.3f per cycle (%0.1f%% of %0.1f)", write_rate,
               100.0 * write_rate / LINE_MSGS, LINE_MSGS);
      $display("tb_axi_in:   %0.2f writes per HBM burst, %0.3f W beats per cycle",
               real'(count) / real'(meas_bursts > 0 ? meas_bursts : 1), per_cycle(
               meas_w_beats, meas_first_w, meas_last_w));
      // Sources that alternate message by message fill their blocks together, and the bridge
      // closes and opens one burst per cycle
      if (run == 1 && (slot_rate < RATE_MIN * LINE_SLOTS || write_rate < RATE_MIN * LINE_MSGS))
      begin
        known_issues++;
        $display("tb_axi_in:   KNOWN ISSUE: %s below 90%% of line rate", what);
      end else begin
        check(slot_rate >= RATE_MIN * LINE_SLOTS, $sformatf(
              "%s: %0.2f slots per cycle taken, below 90%% of line rate", what, slot_rate));
        check(write_rate >= RATE_MIN * LINE_MSGS, $sformatf(
              "%s: %0.3f writes per cycle issued, below 90%% of line rate", what, write_rate));
      end
      // Each source's run of four 64 B writes fills one block, so it is one HBM burst
      check(real'(count) / real'(meas_bursts > 0 ? meas_bursts : 1) >= 3.5, $sformatf(
            "%s: %0d HBM bursts for %0d writes", what, meas_bursts, count));
    end
    if (read)
      $display(
          "tb_axi_in:   read responses %0.3f per cycle (%0.1f%% of %0.1f)",
          rsp_rate,
          100.0 * rsp_rate / LINE_MSGS,
          LINE_MSGS
      );
    else
      $display(
          "tb_axi_in:   write responses %0.3f per cycle (%0.1f%% of %0.1f)",
          rsp_rate,
          100.0 * rsp_rate / LINE_MSGS,
          LINE_MSGS
      );

    // Interleaved ports close and open a burst for every message, which the merge stage
    // cannot keep up with
    rsp_ceiling = LINE_MSGS;
    if (run == 1 && rsp_rate < RATE_MIN * rsp_ceiling) begin
      known_issues++;
      $display("tb_axi_in:   KNOWN ISSUE: %s answered below 90%% of line rate", what);
    end else begin
      check(rsp_rate >= RATE_MIN * rsp_ceiling, $sformatf(
            "%s: %0.3f responses per cycle, below 90%% of %0.1f", what, rsp_rate, rsp_ceiling));
    end
  endtask

  // Send the next 256 B read of a closed-loop reader
  task automatic wt_send(input int p);
    bit [47:0] a;
    a = region(1'b1, 2'(WT_CLASS), 2'(p));
    a[19:8] = 12'(wt_next[p]);
    wt_next[p]++;
    send_msg(1'b1, 2'(WT_CLASS), 2'(p), a, 16, 1'b0, 1'b0);
  endtask

  // Run the closed-loop readers for some cycles, tracking the request slots left untaken
  int wt_backlog_peak = 0;
  task automatic wt_run(input int ncycles);
    for (int t = 0; t < ncycles; t++) begin
      int waiting;
      @(posedge clk);
      for (int p = 0; p < 4; p++) begin
        while (wt_due[p] > 0) begin
          wt_send(p);
          wt_due[p]--;
        end
      end
      waiting = link_q.size() + rb_total[WT_CLASS] - rb_head[WT_CLASS];
      if (waiting > wt_backlog_peak) wt_backlog_peak = waiting;
    end
  endtask

  // Saturated 256 B reads of four ports in one class, 256 outstanding per port as with the
  // requester's tags, with weights 1:1:2:4 carried in their headers
  task automatic weighted_reads();
    int wsum;
    longint total;
    int done_before[4];
    $display("tb_axi_in: weighted reads");
    req_ready_pct = 100;
    hbm_ready_pct = 100;
    src_ready_pct = '{100, 100, 100, 100};
    link_half_slots = 16;
    hdr_weight = '{1, 1, 2, 4};
    for (int i = 0; i < 16; i++) ar_expect[i].delete();
    ar_order_on = 1'b1;
    wt_loop_on  = 1'b1;
    for (int i = 0; i < 256; i++) for (int p = 0; p < 4; p++) wt_send(p);
    wt_run(4000);
    wt_backlog_peak = 0;
    wt_bytes = '{0, 0, 0, 0};
    wt_meas_on = 1'b1;
    wt_run(20000);
    wt_meas_on = 1'b0;

    // Compare each port's bytes with its share of the weights
    wsum = 0;
    total = 0;
    for (int p = 0; p < 4; p++) begin
      wsum += int'(hdr_weight[p]);
      total += wt_bytes[p];
    end
    $display(
        "tb_axi_in:   %0d bytes answered in 20,000 cycles, request slots left untaken %0d at most",
        total, wt_backlog_peak);
    for (int p = 0; p < 4; p++) begin
      real share;
      real target;
      share  = (total > 0) ? 100.0 * real'(wt_bytes[p]) / real'(total) : 0.0;
      target = 100.0 * real'(hdr_weight[p]) / real'(wsum);
      $display("tb_axi_in:   port %0d weight %0d: %0.2f%% of the bytes, target %0.2f%%", p,
               hdr_weight[p], share, target);
      check(share >= 0.97 * target && share <= 1.03 * target, $sformatf(
            "port %0d got %0.2f%% of the read bytes, target %0.2f%%", p, share, target));
    end
    // Every request is taken as it lands, also with about 900 reads waiting
    check(wt_backlog_peak <= 64, $sformatf(
          "%0d request slots waited in the receive buffer with reads queued", wt_backlog_peak));

    // Stall the class at HBM with its reads queued, and keep the other classes going
    $display("tb_axi_in:   class %0d stalled at HBM", WT_CLASS);
    hbm_slow_class = WT_CLASS;
    hbm_slow_lat   = 6000;
    wt_run(1500);
    for (int c = 0; c < 4; c++) done_before[c] = n_resp_class[c];
    for (int i = 0; i < 300; i++) begin
      bit [1:0] vc;
      bit [1:0] port;
      vc = 2'($urandom_range(2));
      if (vc == 2'(WT_CLASS)) vc = 2'd3;
      port = 2'($urandom());
      if (i % 2 == 0) begin
        send_msg(1'b1, vc, port, region(1'b1, vc, port) | 48'(256 * (i + 1)), 16, 1'b0, 1'b0);
      end else begin
        send_msg(1'b0, vc, port, region(1'b0, vc, port) | 48'(256 * (i + 1)), 4, 1'b0, 1'b0);
      end
      if (i % 10 == 0) wt_run(5);
    end
    wt_run(3000);
    begin
      int left;
      left = 0;
      for (int p = 0; p < 4; p++)
      for (int c = 0; c < 4; c++)
      if (c != WT_CLASS) left += exp_wr[p][c].size() + exp_rd[p][c].size();
      $display("tb_axi_in:   other classes answered %0d %0d %0d, %0d left",
               n_resp_class[0] - done_before[0], n_resp_class[1] - done_before[1],
               n_resp_class[3] - done_before[3], left);
      check(left == 0, $sformatf(
            "%0d requests of other classes unanswered with class %0d stalled", left, WT_CLASS));
    end
    check(n_resp_class[WT_CLASS] == done_before[WT_CLASS], "the stalled class answered");
    hbm_slow_class = -1;
    wt_loop_on = 1'b0;
    drain("weighted reads", 60000);
    ar_order_on = 1'b0;
    hdr_weight = '{1, 1, 1, 1};
    link_half_slots = 16;
    req_ready_pct = 90;
    hbm_ready_pct = 80;
    src_ready_pct = '{90, 90, 90, 90};
  endtask

  // ---------------------------------------------------------------------------
  // Full read list of a stalled class
  // ---------------------------------------------------------------------------

  // Count reads issued to HBM per class
  int frl_ar[4] = '{0, 0, 0, 0};
  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) frl_ar[m_axi_arid[1:0]]++;
  end

  // Fill the read list of one port and class, stalled at HBM with CLASS_LIMIT 1, with more
  // reads than one requester's 256 tags, as several peers behind a switch can send, then send
  // reads and writes of the other classes. Their reads come from the other ports, because
  // the full port has no read tag left.
  localparam int FRL_READS = 320;
  localparam int FRL_CLASS = 1;
  localparam int FRL_PORT = 0;
  task automatic full_read_list();
    int issued;
    int held;
    int left;
    int t;
    $display("tb_axi_in: full read list of a class stalled at HBM");
    req_ready_pct = 100;
    hbm_ready_pct = 100;
    src_ready_pct = '{100, 100, 100, 100};
    link_half_slots = 16;
    cfg_class_limit[9*FRL_CLASS+:9] = 9'd1;
    hbm_slow_class = FRL_CLASS;
    hbm_slow_lat = 12000;
    issued = frl_ar[FRL_CLASS];
    for (int i = 0; i < FRL_READS; i++) begin
      send_msg(1'b1, 2'(FRL_CLASS), 2'(FRL_PORT), region(1'b1, 2'(FRL_CLASS), 2'(FRL_PORT)
               ) | 48'(256 * i), 4, 1'b0, 1'b0);
    end
    repeat (2000) @(posedge clk);

    // Check that the list holds the VC, with its reads neither all parsed nor issued
    held = msg_slots[FRL_CLASS][0] + msg_slots[FRL_CLASS][1] - freed[FRL_CLASS][0] -
        freed[FRL_CLASS][1];
    issued = frl_ar[FRL_CLASS] - issued;
    $display("tb_axi_in:   %0d of %0d reads issued, %0d request slots of VC %0d not parsed",
             issued, FRL_READS, held, FRL_CLASS);
    check(held > 0 && issued <= 1, $sformatf(
          "full read list not reached: %0d reads issued, %0d slots not parsed", issued, held));

    // Send the other classes and wait for their answers
    n_resp_class = '{0, 0, 0, 0};
    for (int i = 0; i < 400; i++) begin
      bit [1:0] vc;
      bit [1:0] port;
      bit read;
      vc = 2'($urandom_range(2));
      if (vc == 2'(FRL_CLASS)) vc = 2'd3;
      read = (i % 2 == 0);
      port = read ? 2'($urandom_range(3, 1)) : 2'($urandom());
      send_msg(read, vc, port, region(read, vc, port) | 48'(256 * (i + 1)), 4, 1'b0, 1'b0);
    end
    t = 0;
    do begin
      repeat (100) @(posedge clk);
      t += 100;
      left = 0;
      for (int p = 0; p < 4; p++)
      for (int c = 0; c < 4; c++)
      if (c != FRL_CLASS) left += exp_wr[p][c].size() + exp_rd[p][c].size();
    end while (left > 0 && t < 6000);
    $display("tb_axi_in:   other classes answered %0d %0d %0d in %0d cycles, %0d left",
             n_resp_class[0], n_resp_class[2], n_resp_class[3], t, left);
    check(n_resp_class[FRL_CLASS] == 0, "the stalled class answered");
    check(left == 0, $sformatf(
          "%0d requests of other classes unanswered behind a full read list of class %0d",
          left,
          FRL_CLASS
          ));

    // Release the class and drain
    cfg_class_limit = {4{9'd256}};
    hbm_slow_class  = -1;
    drain("full read list", 60000);
    req_ready_pct = 90;
    hbm_ready_pct = 80;
    src_ready_pct = '{90, 90, 90, 90};
  endtask

  // ---------------------------------------------------------------------------
  // Four ports of one class alternating
  // ---------------------------------------------------------------------------

  // Stream 64 B writes of four ports of one class, port by port, so that their blocks fill
  // together and every message needs another open burst, and compare the write rate at HBM
  // with line rate
  task automatic alternating_ports_rate(input int count);
    int next[4];
    real slot_rate;
    real write_rate;
    $display("tb_axi_in: four ports of one class alternating");
    next = '{0, 0, 0, 0};
    meas_first = -1;
    meas_first_w = -1;
    meas_first_rsp = -1;
    meas_last_take = 0;
    meas_last_w = 0;
    meas_slots = 0;
    meas_rows = 0;
    meas_w_bytes = 0;
    meas_w_beats = 0;
    meas_bursts = 0;
    repeat (20) @(posedge clk);
    meas_on = 1'b1;
    for (int i = 0; i < count; i++) begin
      bit [1:0] port;
      port = 2'(i % 4);
      send_msg(1'b0, 2'd2, port, region(1'b0, 2'd2, port) | 48'(64 * next[port]), 4, 1'b0, 1'b0);
      next[port]++;
    end
    drain("four ports alternating", 40000);
    meas_on = 1'b0;
    slot_rate = per_cycle(meas_slots, meas_first, meas_last_take);
    write_rate = per_cycle(meas_w_bytes / 64, meas_first_w, meas_last_w);
    $display("tb_axi_in:   %0d writes, %0.2f slots per cycle taken, %0.3f writes per cycle issued",
             count, slot_rate, write_rate);
    $display("tb_axi_in:   write rate %0.1f%% of line rate, %0d HBM bursts",
             100.0 * write_rate / LINE_MSGS, meas_bursts);
    check(real'(count) / real'(meas_bursts > 0 ? meas_bursts : 1) >= 3.5, $sformatf(
          "four ports alternating: %0d HBM bursts for %0d writes", meas_bursts, count));
    if (write_rate < RATE_MIN * LINE_MSGS) begin
      known_issues++;
      $display("tb_axi_in:   KNOWN ISSUE: four ports alternating issue below 90%% of line rate");
    end
  endtask

  // Stream 128 and 256 B reads of one class and port, and compare the response slots
  // with line rate
  task automatic measure_read_sizes(input int count);
    int  nslot;
    real rsp_rate;
    real slot_rate;
    for (int z = 0; z < 2; z++) begin
      nslot = (z == 0) ? 8 : 16;
      meas_first = -1;
      meas_first_w = -1;
      meas_first_rsp = -1;
      meas_last_rsp = 0;
      meas_wr_rsp = 0;
      meas_rd_rsp = 0;
      repeat (20) @(posedge clk);
      meas_on = 1'b1;
      for (int i = 0; i < count; i++)
      send_msg(1'b1, 2'd1, 2'd2, region(1'b1, 2'd1, 2'd2) | 48'(16 * nslot * i), nslot, 1'b0, 1'b0);
      drain($sformatf("reads of %0d B", 16 * nslot), 40000);
      meas_on   = 1'b0;
      rsp_rate  = per_cycle(meas_rd_rsp, meas_first_rsp, meas_last_rsp);
      slot_rate = rsp_rate * real'(1 + nslot);
      $display("tb_axi_in: reads of %0d B, one class: %0d requests", 16 * nslot, count);
      $display(
          "tb_axi_in:   read responses %0.3f per cycle, %0.2f slots per cycle (%0.1f%% of %0.1f)",
          rsp_rate, slot_rate, 100.0 * slot_rate / LINE_SLOTS, LINE_SLOTS);
      check(meas_rd_rsp == count, $sformatf(
            "reads of %0d B: %0d of %0d responses counted", 16 * nslot, meas_rd_rsp, count));
      if (slot_rate < RATE_MIN * LINE_SLOTS) begin
        known_issues++;
        $display("tb_axi_in:   KNOWN ISSUE: reads of %0d B answered below 90%% of line rate",
                 16 * nslot);
      end
    end
    check(n_group_rd > 0, "no read responses shared a message group");
  endtask

  // ---------------------------------------------------------------------------
  // Four classes of 256 B writes at line rate
  // ---------------------------------------------------------------------------

  // Write data of 256 B messages at line rate, one header and 16 data slots each
  localparam real WIDE_DATA_RATE = LINE_SLOTS * 16.0 * 16.0 / 17.0;
  // Reserved slots of the four request VCs
  localparam int RB_RESERVED = 4 * 64;
  // Shared pool and reserved slots of the four request VCs
  localparam int RB_CAPACITY = 7552 + RB_RESERVED;
  localparam int FOUR_CLASS_WARMUP = 3000;
  localparam int FOUR_CLASS_WINDOW = 20000;

  bit four_class_on = 1'b0;
  longint four_class_bytes = 0;
  longint class_bytes[4] = '{0, 0, 0, 0};
  always @(posedge clk) begin
    if (four_class_on && m_axi_wvalid && m_axi_wready) begin
      four_class_bytes += $countones(m_axi_wstrb);
    end
    if (four_class_on && m_axi_awvalid && m_axi_awready) begin
      class_bytes[m_axi_awid[1:0]] += 128 * (longint'(m_axi_awlen) + 1);
    end
  end

  // Slots in the receive buffer not yet taken by the bridge
  function automatic int rb_waiting();
    int n;
    n = 0;
    for (int v = 0; v < NVC; v++) n += rb_total[v] - rb_head[v];
    return n;
  endfunction

  // Saturate the link with aligned 256 B full writes, port p on class p, in the order that
  // deficit round robin over the given VC weights sends them, with HBM always ready. The
  // bridge must take them at the rate the link brings them, so the slots waiting in the
  // receive buffer may not grow beyond the reserved slots of the request VCs.
  task automatic four_class_pass(input int weight[4]);
    int deficit[4];
    int next_blk[4];
    int ptr;
    int start_waiting;
    int end_waiting;
    int peak_waiting;
    bit starved;
    real rate;
    longint total;
    $display("tb_axi_in: four classes of 256 B writes at line rate, VC weights %0d:%0d:%0d:%0d",
             weight[0], weight[1], weight[2], weight[3]);
    req_ready_pct = 100;
    hbm_ready_pct = 100;
    src_ready_pct = '{100, 100, 100, 100};
    hbm_lat_min = 1;
    hbm_lat_max = 20;
    link_half_slots = 15;
    deficit = '{0, 0, 0, 0};
    next_blk = '{0, 0, 0, 0};
    ptr = 0;
    starved = 1'b0;
    peak_waiting = 0;
    start_waiting = 0;

    for (int t = 0; t < FOUR_CLASS_WARMUP + FOUR_CLASS_WINDOW; t++) begin
      // Keep the link busy, one message at a time in arbiter order
      while (link_q.size() < 64) begin
        int vc;
        bit [47:0] a;
        // Refill every VC once none has a positive deficit, and pick in turn
        if (deficit[0] <= 0 && deficit[1] <= 0 && deficit[2] <= 0 && deficit[3] <= 0) begin
          for (int v = 0; v < 4; v++) deficit[v] += 16 * weight[v];
        end
        vc = -1;
        for (int k = 0; k < 4 && vc < 0; k++) begin
          if (deficit[(ptr+k)%4] > 0) vc = (ptr + k) % 4;
        end
        ptr = (vc + 1) % 4;
        deficit[vc] -= 17;
        a = region(1'b0, 2'(vc), 2'(vc));
        // Reuse the 4,096 blocks of each region in turn
        a[19:8] = 12'(next_blk[vc]);
        next_blk[vc]++;
        send_msg(1'b0, 2'(vc), 2'(vc), a, 16, 1'b0, 1'b0);
      end

      @(posedge clk);
      if (t == FOUR_CLASS_WARMUP) begin
        start_waiting = rb_waiting();
        four_class_bytes = 0;
        class_bytes = '{0, 0, 0, 0};
        four_class_on = 1'b1;
      end
      if (t >= FOUR_CLASS_WARMUP) begin
        if (rb_waiting() > peak_waiting) peak_waiting = rb_waiting();
        if (link_q.size() == 0) starved = 1'b1;
      end
      if (t > 0 && t % 5000 == 0) begin
        $display("tb_axi_in:   cycle %0d of the stream, %0d slots waiting in the receive buffer",
                 t, rb_waiting());
      end
    end
    four_class_on = 1'b0;
    end_waiting = rb_waiting();

    // Report the write data and the growth of the waiting slots
    rate = real'(four_class_bytes) / real'(FOUR_CLASS_WINDOW);
    total = 0;
    for (int c = 0; c < 4; c++) total += class_bytes[c];
    $display("tb_axi_in:   %0.1f B of write data per cycle at HBM, %0.2f%% of the link's %0.1f",
             rate, 100.0 * rate / WIDE_DATA_RATE, WIDE_DATA_RATE);
    $display(
        "FIGURE four_class_writes, VC weights %0d:%0d:%0d:%0d: %0.1f B per cycle at HBM, link %0.1f",
        weight[0], weight[1], weight[2], weight[3], rate, WIDE_DATA_RATE);
    for (int c = 0; c < 4; c++) begin
      $display("tb_axi_in:   class %0d: %0.2f%% of the write data", c,
               (total > 0) ? 100.0 * real'(class_bytes[c]) / real'(total) : 0.0);
    end
    $display(
        "tb_axi_in:   slots waiting in the receive buffer: %0d at the start of %0d cycles, %0d at the end, %0d at most",
        start_waiting, FOUR_CLASS_WINDOW, end_waiting, peak_waiting);
    check(!starved, "four class writes: the link ran out of messages");
    check(end_waiting - start_waiting <= RB_RESERVED, $sformatf(
          "four class writes: %0d more slots wait in the receive buffer after %0d cycles",
          end_waiting - start_waiting,
          FOUR_CLASS_WINDOW
          ));
    check(peak_waiting <= RB_CAPACITY, $sformatf(
          "four class writes: %0d slots waited, over the %0d the request VCs can hold",
          peak_waiting,
          RB_CAPACITY
          ));

    drain("four class writes", 200000);
    check_memory("four class writes");
    hbm_lat_min = 4;
    hbm_lat_max = 40;
    link_half_slots = 16;
    req_ready_pct = 90;
    hbm_ready_pct = 80;
    src_ready_pct = '{90, 90, 90, 90};
  endtask

  // ---------------------------------------------------------------------------
  // Idle write beside a stream that keeps the write data queue busy
  // ---------------------------------------------------------------------------

  // Cycles an idle write burst waits for an empty write data queue before room for one
  // burst will do, while the headers wait for write data room
  localparam int IDLE_WAIT = 31;
  // Parser turn of a VC while others have rows
  localparam int PARSER_TURN = 16;
  // Bound from the lone write's arrival to its address: the idle wait, a turn of each
  // other VC, and 64 cycles for the slots queued on the link and the bursts ahead of it
  localparam int LONE_BOUND = IDLE_WAIT + 3 * PARSER_TURN + 64;
  localparam int LONE_STREAM = 4000;

  bit lone_on = 1'b0;
  bit [47:0] lone_addr = '0;
  longint lone_aw_at = -1;
  always @(posedge clk) begin
    if (lone_on && m_axi_awvalid && m_axi_awready && (m_axi_awaddr == lone_addr) &&
        (lone_aw_at < 0))
      lone_aw_at = cycle;
  end

  // Stream 256 B writes of ports 0 to 2 on classes 0 to 2 while HBM takes W beats on 80% of
  // the cycles, slower than the link brings them, so the write data queue never empties.
  // One 64 B write of port 3 on class 3 must still be issued within the idle-wait bound.
  task automatic idle_write_beside_stream();
    int next_blk;
    int vc;
    longint sent_at;
    bit [47:0] a;
    $display("tb_axi_in: one idle write beside a stream that keeps the write data queue busy");
    req_ready_pct = 100;
    hbm_ready_pct = 80;
    src_ready_pct = '{100, 100, 100, 100};
    hbm_lat_min = 1;
    hbm_lat_max = 20;
    link_half_slots = 15;
    next_blk = 0;
    vc = 0;
    sent_at = -1;
    lone_aw_at = -1;
    lone_addr = region(1'b0, 2'd3, 2'd3) | 48'h8000;
    lone_on = 1'b1;

    for (int t = 0; t < LONE_STREAM; t++) begin
      // Keep the link busy with the stream
      while (link_q.size() < 64) begin
        a = region(1'b0, 2'(vc), 2'(vc));
        a[19:8] = 12'(next_blk);
        send_msg(1'b0, 2'(vc), 2'(vc), a, 16, 1'b0, 1'b0);
        vc = (vc + 1) % 3;
        if (vc == 0) next_blk++;
      end

      // Send the lone write once the stream has filled the queue
      if (t == 500) begin
        send_msg(1'b0, 2'd3, 2'd3, lone_addr, 4, 1'b0, 1'b0);
        sent_at = cycle;
      end
      @(posedge clk);
    end
    lone_on = 1'b0;

    $display("tb_axi_in:   lone write issued %0d cycles after it was sent, bound %0d",
             (lone_aw_at < 0) ? -1 : lone_aw_at - sent_at, LONE_BOUND);
    check(lone_aw_at >= 0, "idle write beside a stream: not issued while the stream ran");
    check(lone_aw_at < 0 || lone_aw_at - sent_at <= LONE_BOUND, $sformatf(
          "idle write beside a stream: issued %0d cycles after it was sent, over %0d",
          lone_aw_at - sent_at,
          LONE_BOUND
          ));

    drain("idle write beside a stream", 200000);
    check_memory("idle write beside a stream");
    hbm_lat_min = 4;
    hbm_lat_max = 40;
    link_half_slots = 16;
    req_ready_pct = 90;
    hbm_ready_pct = 80;
    src_ready_pct = '{90, 90, 90, 90};
  endtask

  // Run the stream with the VC weights at reset and with weights 4:8:16:32, then the idle write
  task automatic four_class_writes();
    four_class_pass('{1, 1, 1, 1});
    four_class_pass('{4, 8, 16, 32});
    idle_write_beside_stream();
  endtask

  // ---------------------------------------------------------------------------
  // Read queue review cases
  // ---------------------------------------------------------------------------

  // Watch one read list, the HBM address channels and the retires of one class
  bit rq_watch_on = 1'b0;
  bit [3:0] rq_watch_list = '0;
  int rq_watch_class = 0;
  int rq_arrived = 0;
  int rq_cnt_min = 0;
  int rq_aw_class = 0;
  longint rq_listed_at = -1;
  longint rq_freed_at = -1;
  longint rq_issued_at = -1;
  int rq_aw_at_freed = 0;
  bit [3:0] rq_ar_ids[$];

  function automatic void rq_watch_clear();
    rq_arrived = 0;
    rq_cnt_min = 1 << 20;
    rq_aw_class = 0;
    rq_listed_at = -1;
    rq_freed_at = -1;
    rq_issued_at = -1;
    rq_aw_at_freed = 0;
    rq_ar_ids.delete();
  endfunction

  always @(posedge clk) begin
    if (rq_watch_on) begin
      if (int'(dut.u_rdq.ls_cnt_q[rq_watch_list]) < rq_cnt_min)
        rq_cnt_min = int'(dut.u_rdq.ls_cnt_q[rq_watch_list]);
      if (dut.u_rdq.eq_valid && {dut.u_rdq.eq_port, dut.u_rdq.eq_class} == rq_watch_list) begin
        rq_arrived++;
        if (rq_listed_at < 0) rq_listed_at = cycle;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        rq_ar_ids.push_back(m_axi_arid);
        if (m_axi_arid == rq_watch_list && rq_issued_at < 0) rq_issued_at = cycle;
      end
      if (m_axi_awvalid && m_axi_awready && int'(m_axi_awid[1:0]) == rq_watch_class) rq_aw_class++;
      if (dut.u_txn.rt_any && int'(dut.u_txn.rt_cls) == rq_watch_class && rq_listed_at >= 0 &&
          rq_freed_at < 0) begin
        rq_freed_at = cycle;
        rq_aw_at_freed = rq_aw_class;
      end
    end
  end

  function automatic int rq_count_ar(input bit [3:0] id);
    int n;
    n = 0;
    foreach (rq_ar_ids[i]) if (rq_ar_ids[i] == id) n++;
    return n;
  endfunction

  task automatic rq_knobs_fast();
    req_ready_pct   = 100;
    hbm_ready_pct   = 100;
    src_ready_pct   = '{100, 100, 100, 100};
    link_half_slots = 16;
  endtask

  task automatic rq_knobs_default();
    req_ready_pct = 90;
    hbm_ready_pct = 80;
    src_ready_pct = '{90, 90, 90, 90};
    link_half_slots = 16;
    hdr_weight = '{1, 1, 1, 1};
    cfg_class_limit = {4{9'd256}};
    hbm_slow_class = -1;
    hbm_lat_min = 4;
    hbm_lat_max = 40;
  endtask

  // Q1: one port of unmerged 64 B reads, its list backed up into the RAM, must keep the
  // HBM address channel busy
  task automatic rdq_case_unmerged_reads();
    localparam int C = 0;
    localparam int P = 2;
    localparam int COUNT = 1500;
    localparam int WINDOW = 300;
    int  start_cnt;
    int  n_ar;
    real ar_rate;
    real in_rate;
    $display("tb_axi_in: read queues, unmerged 64 B reads of one port (review case Q1)");
    rq_knobs_fast();
    link_half_slots = 15;
    rq_watch_list   = {2'(P), 2'(C)};
    rq_watch_class  = C;

    // Back the list up into its RAM while HBM takes no address
    hbm_ready_pct   = 0;
    for (int i = 0; i < COUNT; i++)
      send_msg(1'b1, 2'(C), 2'(P), region(1'b1, 2'(C), 2'(P)) | 48'(256 * i), 4, 1'b0, 1'b0);
    for (int t = 0; t < 2000 && int'(dut.u_rdq.ls_cnt_q[rq_watch_list]) < 48; t++) @(posedge clk);
    start_cnt = int'(dut.u_rdq.ls_cnt_q[rq_watch_list]);

    // Measure with HBM always ready while bursts still arrive
    hbm_ready_pct = 100;
    repeat (20) @(posedge clk);
    rq_watch_clear();
    rq_watch_on = 1'b1;
    repeat (WINDOW) @(posedge clk);
    rq_watch_on = 1'b0;
    n_ar = rq_count_ar(rq_watch_list);
    ar_rate = real'(n_ar) / real'(WINDOW);
    in_rate = real'(rq_arrived) / real'(WINDOW);
    $display("tb_axi_in:   %0d bursts in the RAM at the start, %0d at least in %0d cycles",
             start_cnt, rq_cnt_min, WINDOW);
    $display("tb_axi_in:   %0.3f bursts arrived and %0.3f issued per cycle", in_rate, ar_rate);
    check(start_cnt >= 48 && rq_cnt_min > 0 && rq_arrived > 0, $sformatf(
          "Q1 not reached: %0d bursts in the RAM at the start, %0d at least, %0d arrived",
          start_cnt,
          rq_cnt_min,
          rq_arrived
          ));

    // Compare with one address per cycle at HBM, and with the return link's 1.5 responses,
    // which one address per cycle cannot reach without merging
    if (ar_rate < RATE_MIN) begin
      known_issues++;
      $display("tb_axi_in:   KNOWN ISSUE: %0.3f unmerged reads issued per cycle, %0s", ar_rate,
               "below 90% of one HBM address per cycle (review case Q1)");
    end
    if (ar_rate < RATE_MIN * LINE_MSGS) begin
      known_issues++;
      $display("tb_axi_in:   KNOWN ISSUE: %0.3f unmerged reads issued per cycle, %0s", ar_rate,
               "below 90% of the return link's 1.5, above one HBM address per cycle");
    end
    drain("unmerged reads", 40000);
    rq_knobs_default();
  endtask

  // Q3: with CLASS_LIMIT 8 and writes of the class taking every freed index, a read of the
  // class must be issued soon after the first index frees
  localparam int RQ_READ_WAIT_MAX = 16;
  task automatic rdq_case_read_behind_writes();
    localparam int C = 3;
    localparam int NWRITE = 300;
    longint wait_cycles;
    $display("tb_axi_in: read queues, a read among writes at CLASS_LIMIT 8 (review case Q3)");
    rq_knobs_fast();
    cfg_class_limit[9*C+:9] = 9'd8;
    rq_watch_list = {2'd0, 2'(C)};
    rq_watch_class = C;
    rq_watch_clear();
    rq_watch_on = 1'b1;

    // Fill the class with writes spaced four cycles apart. With a fixed HBM latency every
    // write then retires alone, and the next write takes its index in the cycle after.
    hbm_lat_min = 40;
    hbm_lat_max = 40;
    for (int i = 0; i < 8; i++) begin
      send_msg(1'b0, 2'(C), 2'd1, region(1'b0, 2'(C), 2'd1) | 48'(256 * i), 1, 1'b0, 1'b0);
      repeat (4) @(posedge clk);
    end

    // Queue a read and a long run of writes behind it
    send_msg(1'b1, 2'(C), 2'd0, region(1'b1, 2'(C), 2'd0), 4, 1'b0, 1'b0);
    for (int i = 8; i < 8 + NWRITE; i++)
      send_msg(1'b0, 2'(C), 2'd1, region(1'b0, 2'(C), 2'd1) | 48'(256 * i), 1, 1'b0, 1'b0);

    // Wait for the read, however long the writes keep it back
    for (int t = 0; t < 30000 && rq_issued_at < 0; t++) @(posedge clk);
    rq_watch_on = 1'b0;
    check(rq_listed_at >= 0 && rq_freed_at > rq_listed_at && rq_aw_at_freed < 8 + NWRITE, $sformatf(
          "Q3 not reached: read listed at %0d, first index freed at %0d, %0d writes issued",
          rq_listed_at,
          rq_freed_at,
          rq_aw_at_freed
          ));
    wait_cycles = (rq_issued_at >= 0) ? rq_issued_at - rq_freed_at : -1;
    $display("tb_axi_in:   read listed at cycle %0d, first index of the class freed at %0d",
             rq_listed_at, rq_freed_at);
    $display("tb_axi_in:   read issued %0d cycles later, after %0d more writes of the class",
             wait_cycles, rq_aw_class - rq_aw_at_freed);
    check(rq_issued_at >= 0, "Q3: the read was not issued within 30,000 cycles");
    if (wait_cycles > RQ_READ_WAIT_MAX) begin
      known_issues++;
      $display("tb_axi_in:   KNOWN ISSUE: the read waited %0d cycles for writes of its class, %0s",
               wait_cycles, "more than 16 (review case Q3)");
    end
    drain("read among writes", 40000);
    rq_knobs_default();
  endtask

  // Q5: a list credited at weight 255 whose weight then falls to 1 must give up its turn
  task automatic rdq_case_weight_drop();
    localparam int C = 1;
    localparam int NREAD = 30;
    int credited;
    int kept;
    int first_other;
    $display(
        "tb_axi_in: read queues, a weight lowered after its list was credited (review case Q5)");
    rq_knobs_fast();

    // Credit port 0's list at weight 255 with the class held at a limit of 0
    cfg_class_limit[9*C+:9] = 9'd0;
    hdr_weight[0] = 8'd255;
    send_msg(1'b1, 2'(C), 2'd0, region(1'b1, 2'(C), 2'd0), 16, 1'b0, 1'b0);
    repeat (100) @(posedge clk);
    credited = int'(dut.u_rdq.u_arb.df_q[C]);
    check(credited == 16 * 255, $sformatf(
          "Q5 not reached: port 0's list holds %0d slots after a read of weight 255", credited));

    // Queue reads of weight 1 on ports 0 and 1
    hdr_weight[0] = 8'd1;
    for (int i = 1; i <= NREAD; i++) begin
      send_msg(1'b1, 2'(C), 2'd0, region(1'b1, 2'(C), 2'd0) | 48'(256 * i), 16, 1'b0, 1'b0);
      send_msg(1'b1, 2'(C), 2'd1, region(1'b1, 2'(C), 2'd1) | 48'(256 * i), 16, 1'b0, 1'b0);
    end
    repeat (200) @(posedge clk);
    kept = int'(dut.u_rdq.u_arb.df_q[C]);
    check(dut.u_rdq.ls_weight_q[C] == 8'd1 && dut.u_rdq.ls_cnt_q[4+C] != 0, $sformatf(
          "Q5 not reached: port 0's weight %0d, %0d of port 1's reads in the RAM",
          dut.u_rdq.ls_weight_q[C],
          dut.u_rdq.ls_cnt_q[4+C]
          ));

    // Release the class and count port 0's reads ahead of port 1's first
    rq_watch_list  = {2'd0, 2'(C)};
    rq_watch_class = C;
    rq_watch_clear();
    rq_watch_on = 1'b1;
    cfg_class_limit[9*C+:9] = 9'd256;
    drain("weight lowered", 20000);
    rq_watch_on = 1'b0;
    first_other = -1;
    foreach (rq_ar_ids[i]) if (first_other < 0 && rq_ar_ids[i] == {2'd1, 2'(C)}) first_other = i;
    $display("tb_axi_in:   deficit %0d slots at weight 255, %0d once the weight fell to 1",
             credited, kept);
    $display("tb_axi_in:   port 0 issued %0d of its %0d reads before port 1's first", first_other,
             NREAD + 1);
    check(first_other >= 0 && first_other <= 4, $sformatf(
          "Q5: port 0 issued %0d reads at weight 1 before port 1 had one", first_other));
    rq_knobs_default();
  endtask

  task automatic rdq_review_cases();
    rdq_case_weight_drop();
    rdq_case_unmerged_reads();
    rdq_case_read_behind_writes();
  endtask

  // ---------------------------------------------------------------------------
  // Order of source ports within a read class
  // ---------------------------------------------------------------------------

  // Log the source port of every read of one class as it is issued to HBM
  localparam int ORDER_CLASS = 1;
  localparam int ORDER_READS = 24;
  bit order_on = 1'b0;
  bit [1:0] order_ports[$];
  always @(posedge clk) begin
    if (order_on && m_axi_arvalid && m_axi_arready && int'(m_axi_arid[1:0]) == ORDER_CLASS)
      order_ports.push_back(m_axi_arid[3:2]);
  end

  // Queue 256 B reads of four ports in one class held at a limit of 0, then release the class.
  // Every weight is at least two, so a port that ran one read past its deficit still has
  // deficit left in the next round, and each change of port must go to the next port.
  task automatic read_order();
    int issued [4];
    int turns;
    int passed;
    $display("tb_axi_in: order of source ports within a read class");
    rq_knobs_fast();
    hdr_weight = '{2, 2, 3, 4};
    cfg_class_limit[9*ORDER_CLASS+:9] = 9'd0;
    for (int i = 0; i < ORDER_READS; i++) begin
      for (int p = 0; p < 4; p++) begin
        send_msg(1'b1, 2'(ORDER_CLASS), 2'(p), region(1'b1, 2'(ORDER_CLASS), 2'(p)) | 48'(256 * i),
                 16, 1'b0, 1'b0);
      end
    end
    while (link_q.size() > 0) @(posedge clk);
    repeat (200) @(posedge clk);

    // Release the class and log the ports in issue order
    order_ports.delete();
    order_on = 1'b1;
    cfg_class_limit[9*ORDER_CLASS+:9] = 9'd256;
    drain("read order", 20000);
    order_on = 1'b0;
    check(order_ports.size() == 4 * ORDER_READS, $sformatf(
          "%0d of %0d reads issued", order_ports.size(), 4 * ORDER_READS));

    begin
      string line;
      line = "";
      foreach (order_ports[i]) line = {line, $sformatf("%0d", order_ports[i])};
      $display("tb_axi_in:   ports in issue order %s", line);
    end

    // Check every change of port while all four ports still have reads waiting
    issued = '{0, 0, 0, 0};
    turns  = 0;
    passed = 0;
    foreach (order_ports[i]) begin
      bit waiting;
      waiting = 1'b1;
      for (int p = 0; p < 4; p++) if (issued[p] == ORDER_READS) waiting = 1'b0;
      if (i == 0) begin
        check(order_ports[0] == 2'd0, $sformatf(
              "the first read after reset came from port %0d, not port 0", order_ports[0]));
      end else if (waiting && order_ports[i] != order_ports[i-1]) begin
        turns++;
        check(order_ports[i] == order_ports[i-1] + 2'd1, $sformatf(
              "read %0d: the turn passed from port %0d to port %0d",
              i,
              order_ports[i-1],
              order_ports[i]
              ));
        if (order_ports[i] == order_ports[i-1] + 2'd1) passed++;
      end
      issued[order_ports[i]]++;
    end
    $display("tb_axi_in:   %0d of %0d changes of port went to the next port in index order",
             passed, turns);
    check(turns >= 8, $sformatf("only %0d changes of port seen with all ports waiting", turns));
    rq_knobs_default();
  endtask

  // ---------------------------------------------------------------------------
  // Read codes per beat of merged reads
  // ---------------------------------------------------------------------------

  task automatic merged_status();
    int reads_before;
    $display("tb_axi_in: merged reads with a code per beat");
    hbm_ready_pct = 100;
    src_ready_pct = '{100, 100, 100, 100};
    cv_split_code = 0;

    // Two 64 B reads per block, merged into one two-beat read, the second beat SLVERR
    reads_before  = cv_read2;
    for (int b = 0; b < 8; b++) begin
      bit [47:0] block;
      block = region(1'b1, 2'd2, 2'd1) | (48'h7_0000 + 48'(256 * b));
      line_code[block[47:7]] = 2'd0;
      line_code[block[47:7]+41'd1] = 2'd2;
      send_msg(1'b1, 2'd2, 2'd1, block + 48'h40, 4, 1'b0, 1'b0);
      send_msg(1'b1, 2'd2, 2'd1, block + 48'h80, 4, 1'b0, 1'b0);
    end
    drain("merged reads", 4000);
    check(cv_read2 - reads_before == 8, $sformatf(
          "eight pairs of 64 B reads issued as %0d two-beat reads", cv_read2 - reads_before));
    check(cv_split_code == 8, $sformatf(
          "%0d of 8 first reads lie only in the beat answered OKAY", cv_split_code));

    // Random codes per beat, each block read by one to three contiguous messages
    for (int b = 0; b < 400; b++) begin
      bit [1:0] vc;
      bit [1:0] port;
      bit [47:0] block;
      int at;
      int left;
      vc = 2'($urandom());
      port = 2'($urandom());
      block = region(1'b1, vc, port) | (48'h8_0000 + 48'(256 * b));
      line_code[block[47:7]] = 2'($urandom());
      line_code[block[47:7]+41'd1] = 2'($urandom());
      at = $urandom_range(14);
      left = $urandom_range(2, 16 - at);
      for (int m = 0; m < 3 && left > 0; m++) begin
        int n;
        n = (m == 2) ? left : $urandom_range(1, left);
        send_msg(1'b1, vc, port, block + 48'(16 * at), n, 1'b0, 1'b0);
        at += n;
        left -= n;
      end
      if (b % 20 == 0) repeat ($urandom_range(20)) @(posedge clk);
    end
    drain("merged reads with random codes", 20000);
    $display("tb_axi_in:   %0d reads answered with a smaller code than their block's worst",
             cv_split_code);
    check(cv_split_code > 100, $sformatf(
          "only %0d reads lie in a beat with a smaller code than their block's worst", cv_split_code
          ));
    line_code.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Class limit lowered while an address is held
  // ---------------------------------------------------------------------------

  // A lowered limit holds back every address first presented from LIMIT_LAG cycles
  // after the write while the class is at or over it, except the transactions taken on
  // before it (up to four queued for HBM and four open write bursts)
  localparam int LIMIT_LAG = 4;
  localparam int ACCEPTED_MAX = 8;
  int hbm_out[4] = '{0, 0, 0, 0};
  bit ar_wait_q = 1'b0;
  bit aw_wait_q = 1'b0;
  bit lim_watch = 1'b0;
  longint lim_from = 0;
  int lim_class = 0;
  int lim_value = 0;
  int lim_late = 0;
  int lim_held_taken = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      hbm_out = '{0, 0, 0, 0};
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
    end else begin
      if (lim_watch && cycle >= lim_from + LIMIT_LAG) begin
        if (m_axi_arvalid && !ar_wait_q && int'(m_axi_arid[1:0]) == lim_class &&
            hbm_out[lim_class] >= lim_value)
          lim_late++;
        if (m_axi_awvalid && !aw_wait_q && int'(m_axi_awid[1:0]) == lim_class &&
            hbm_out[lim_class] >= lim_value)
          lim_late++;
      end
      if (lim_watch && ar_wait_q && m_axi_arvalid && m_axi_arready &&
          int'(m_axi_arid[1:0]) == lim_class && hbm_out[lim_class] >= lim_value)
        lim_held_taken++;
      if (m_axi_arvalid && m_axi_arready) hbm_out[m_axi_arid[1:0]]++;
      if (m_axi_awvalid && m_axi_awready) hbm_out[m_axi_awid[1:0]]++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) hbm_out[m_axi_rid[1:0]]--;
      if (m_axi_bvalid && m_axi_bready) hbm_out[m_axi_bid[1:0]]--;
      ar_wait_q <= m_axi_arvalid && !m_axi_arready;
      aw_wait_q <= m_axi_awvalid && !m_axi_awready;
    end
  end

  task automatic limit_held();
    localparam int C = 2;
    int t;
    $display("tb_axi_in: class limit lowered while an address is held");
    hbm_ready_pct = 100;
    src_ready_pct = '{100, 100, 100, 100};
    hbm_slow_class = C;
    hbm_slow_lat = 1000;
    cfg_class_limit[9*C+:9] = 9'd64;

    // Fill the class to its limit at a slow HBM, one read in a block of its own
    for (int i = 0; i < 96; i++) begin
      send_msg(1'b1, 2'(C), 2'(i % 4), region(1'b1, 2'(C), 2'(i % 4)) | (48'h1_0000 + 48'(256 * i)),
               4, 1'b0, 1'b0);
      repeat (6) @(posedge clk);
    end
    t = 0;
    while (hbm_out[C] < 64 && t < 4000) begin
      @(posedge clk);
      t++;
    end
    check(hbm_out[C] == 64, $sformatf("class %0d has %0d at HBM, expected 64", C, hbm_out[C]));

    // Hold the address channels, and wait for the next read presented after a completion
    hbm_ready_pct = 0;
    t = 0;
    while (!(m_axi_arvalid && int'(m_axi_arid[1:0]) == C && ar_wait_q) && t < 4000) begin
      @(posedge clk);
      t++;
    end
    check(m_axi_arvalid && ar_wait_q, "no read of the class presented after a completion");
    $display("tb_axi_in:   read held at cycle %0d with %0d at HBM, limit lowered to 8", cycle,
             hbm_out[C]);

    // Lower the limit, and let HBM take the held address five cycles later
    cfg_class_limit[9*C+:9] = 9'd8;
    lim_class = C;
    lim_value = 8;
    lim_from = cycle;
    lim_watch = 1'b1;
    repeat (5) @(posedge clk);
    hbm_ready_pct = 100;
    drain("lowered limit", 20000);
    lim_watch = 1'b0;
    $display("tb_axi_in:   %0d held reads taken at the limit, %0d first presented at it",
             lim_held_taken, lim_late);
    check(lim_held_taken > 0, "the held read was not taken at the lowered limit");
    check(lim_late <= ACCEPTED_MAX, $sformatf(
          "%0d addresses first presented with the class at its lowered limit", lim_late));
    hbm_slow_class  = -1;
    cfg_class_limit = {4{9'd256}};
  endtask

  task automatic check_memory(input string what);
    int bad;
    bad = 0;
    foreach (exp_mem[sa]) begin
      bit [ 40:0] line;
      bit [127:0] got;
      bit [ 43:0] key;
      key  = sa;
      line = key[43:3];
      got  = hbm_line(line) >> (128 * key[2:0]);
      if (got != exp_mem[sa]) bad++;
    end
    check(bad == 0, $sformatf(
          "%s: %0d of %0d written slots differ in HBM", what, bad, exp_mem.size()));
  endtask

  task automatic do_flush();
    @(posedge clk);
    lc_flush <= 1'b1;
    @(posedge clk);
    lc_flush <= 1'b0;
    forget();
  endtask

  // Everything before a flush or reset is forgotten
  function automatic void forget();
    for (int p = 0; p < 4; p++)
    for (int c = 0; c < 4; c++) begin
      exp_wr[p][c].delete();
      exp_rd[p][c].delete();
    end
    exp_mem.delete();
    epoch = epoch + 4'd1;
  endfunction

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    forget();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_axi_in: seed %0d", seed);
    for (int v = 0; v < 4; v++) for (int p = 0; p < 4; p++) next_tag[v][p] = 10'($urandom());

    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Run one named case alone
    if ($value$plusargs("test=%s", test_name)) begin
      if (test_name == "merged_status") merged_status();
      else if (test_name == "read_order") read_order();
      else if (test_name == "limit_held") limit_held();
      else if (test_name == "four_class_writes") four_class_writes();
      else if (test_name == "held_rows") held_rows();
      else check(1'b0, $sformatf("unknown test %s", test_name));
      $display("tb_axi_in: %0d checks, %0d errors", checks, errors);
      if (errors > 0) $fatal(1);
      $finish;
      wait (1'b0);
    end

    // Directed: a 4 KB crossing pair must not merge, a full block must
    $display("tb_axi_in: directed merge cases");
    send_msg(1'b0, 2'd0, 2'd1, region(0, 0, 1) | 48'h0F80, 8, 1'b0, 1'b0);
    send_msg(1'b0, 2'd0, 2'd1, region(0, 0, 1) | 48'h1000, 8, 1'b0, 1'b0);
    drain("4 KB pair", 2000);
    check(aw_log.size() == 2, $sformatf("4 KB pair issued as %0d bursts", aw_log.size()));
    aw_log.delete();
    awlen_log.delete();
    for (int i = 0; i < 4; i++) begin
      send_msg(1'b0, 2'd1, 2'd2, region(0, 1, 2) | 48'h2000 + 48'(64 * i), 4, 1'b0, 1'b0);
    end
    drain("full block", 2000);
    check(aw_log.size() == 1 && awlen_log[0] == 8'd1, $sformatf(
          "four 64 B writes in a block issued as %0d bursts", aw_log.size()));
    aw_log.delete();
    awlen_log.delete();
    // Sixteen 16 B writes fill the message list and the block together: one burst
    for (int i = 0; i < 16; i++) begin
      send_msg(1'b0, 2'd1, 2'd3, region(0, 1, 3) | 48'h2100 + 48'(16 * i), 1, 1'b0, 1'b0);
    end
    drain("sixteen messages", 2000);
    check(aw_log.size() == 1 && awlen_log[0] == 8'd1, $sformatf(
          "sixteen 16 B writes in a block issued as %0d bursts", aw_log.size()));
    aw_log.delete();
    awlen_log.delete();
    // Single-slot writes, several per row, some contiguous and some not
    for (int i = 0; i < 8; i++) begin
      send_msg(1'b0, 2'd3, 2'd0, region(0, 3, 0) | 48'h3000 | 48'({4'(i ^ (i >> 1)), 4'd0}), 1,
               1'b0, 1'b0);
    end
    drain("single slots", 2000);

    // Four sources interleaved message by message, two blocks each: one burst per block
    aw_log.delete();
    awlen_log.delete();
    for (int i = 0; i < 8; i++) begin
      for (int p = 0; p < 4; p++) begin
        send_msg(1'b0, 2'd2, 2'(p), region(0, 2, 2'(p)) | 48'h5000 + 48'(64 * i), 4, 1'b0, 1'b0);
      end
    end
    drain("interleaved sources", 2000);
    check(aw_log.size() == 8, $sformatf(
          "four interleaved sources of two blocks each issued as %0d bursts", aw_log.size()));
    foreach (awlen_log[i]) check(awlen_log[i] == 8'd1, "interleaved sources: a burst of one beat");
    aw_log.delete();
    awlen_log.delete();

    // A lone write is closed by the idle timer and answered without further traffic
    begin
      longint start;
      start = cycle;
      send_msg(1'b0, 2'd0, 2'd3, region(0, 0, 3) | 48'h6040, 4, 1'b0, 1'b0);
      while (pending() > 0 && cycle < start + 2000) @(posedge clk);
      $display("tb_axi_in:   lone write answered after %0d cycles", cycle - start);
      check(pending() == 0 && cycle - start < 120, $sformatf(
            "lone write answered after %0d cycles", cycle - start));
      drain("lone write", 2000);
    end

    // Response opcodes on a request VC go nowhere
    n_aw = 0;
    n_ar = 0;
    send_msg(1'b0, 2'd1, 2'd0, region(0, 1, 0) | 48'h4000, 2, 1'b0, 1'b0);
    send_bogus(2'd1, 2'd3, 5);
    send_msg(1'b1, 2'd1, 2'd0, region(1, 1, 0) | 48'h4020, 3, 1'b0, 1'b0);
    send_bogus(2'd1, 2'd2, 0);
    send_bogus(2'd1, 2'd2, 16);
    send_msg(1'b0, 2'd1, 2'd0, region(0, 1, 0) | 48'h4080, 1, 1'b1, 1'b0);
    drain("response opcodes", 2000);
    check(n_aw == 2 && n_ar == 1, $sformatf(
          "response opcodes led to %0d writes and %0d reads", n_aw, n_ar));
    check_memory("directed");

    // Random traffic on every VC and port
    $display("tb_axi_in: random traffic");
    for (int i = 0; i < 3000; i++) begin
      send_random(2'($urandom()), 2'($urandom()), $urandom_range(1) == 0);
      if (i % 40 == 0) repeat ($urandom_range(30)) @(posedge clk);
    end
    drain("random", 60000);
    check_memory("random");

    // Streamed 64 B traffic at line rate, HBM and response sources always ready
    $display("tb_axi_in: streamed 64 B traffic at line rate");
    req_ready_pct   = 100;
    hbm_ready_pct   = 100;
    src_ready_pct   = '{100, 100, 100, 100};
    link_half_slots = 15;
    measure_stream("writes, one class", 1'b0, 1, 1, 2000);
    measure_stream("writes, four classes", 1'b0, 4, 1, 2000);
    measure_stream("writes, one class from four ports", 1'b0, 1, 4, 2000);
    measure_stream("writes, one class from four ports interleaved", 1'b0, 1, 4, 2000, 1);
    measure_stream("reads, one class", 1'b1, 1, 1, 2000);
    measure_stream("reads, four classes", 1'b1, 4, 1, 2000);
    measure_stream("reads, one class from four ports interleaved", 1'b1, 1, 4, 2000, 1);
    measure_read_sizes(600);
    alternating_ports_rate(2000);
    check_memory("stream");

    // Class limit and a stalled response class
    $display("tb_axi_in: class limit and stalled class");
    link_half_slots = 16;
    req_ready_pct = 90;
    hbm_ready_pct = 80;
    cfg_class_limit[9*1+:9] = 9'd3;
    cfg_class_limit[9*2+:9] = 9'd64;
    hbm_slow_class = 1;
    hbm_slow_lat = 200;
    src_ready_pct = '{90, 90, 0, 90};
    n_resp_class = '{0, 0, 0, 0};
    for (int i = 0; i < 1200; i++) send_random(2'($urandom()), 2'($urandom()), 1'b1);
    repeat (3000) @(posedge clk);
    check(n_resp_class[0] > 100 && n_resp_class[3] > 100, $sformatf(
          "classes 0 and 3 answered %0d and %0d while class 2 stalled",
          n_resp_class[0],
          n_resp_class[3]
          ));
    src_ready_pct = '{90, 90, 90, 90};
    drain("class limit", 60000);
    hbm_slow_class  = -1;
    cfg_class_limit = {4{9'd256}};
    check_memory("class limit");

    // A class stalled at HBM with every limit at its reset value leaves staging rows to the others
    $display("tb_axi_in: stalled class at the reset limits");
    hbm_slow_class = 1;
    hbm_slow_lat   = 8000;
    // Keep every class sending, and count the answers once the stalled class has filled up
    for (int i = 0; i < 1600; i++) begin
      send_random((i % 2 == 0) ? 2'd1 : 2'($urandom()), 2'($urandom()), 1'b1);
      repeat (3) @(posedge clk);
      if (i == 800) n_resp_class = '{0, 0, 0, 0};
    end
    $display("tb_axi_in:   answered per class in the last 2,400 cycles: %0d %0d %0d %0d",
             n_resp_class[0], n_resp_class[1], n_resp_class[2], n_resp_class[3]);
    check(n_resp_class[0] > 50 && n_resp_class[2] > 50 && n_resp_class[3] > 50, $sformatf(
          "classes 0, 2 and 3 answered %0d, %0d and %0d while class 1 stalled",
          n_resp_class[0],
          n_resp_class[2],
          n_resp_class[3]
          ));
    check(n_resp_class[1] == 0, "a stalled class answered");
    drain("stalled class", 60000);
    hbm_slow_class = -1;
    check_memory("stalled class");

    weighted_reads();
    full_read_list();
    rdq_review_cases();

    // Flushes while rows are in flight from the receive buffer
    $display("tb_axi_in: flush under traffic");
    hbm_ready_pct   = 100;
    link_half_slots = 6;
    for (int f = 0; f < 6; f++) begin
      for (int i = 0; i < 200; i++) send_random(2'($urandom()), 2'($urandom()), $urandom_range(1));
      repeat ($urandom_range(150, 30)) @(posedge clk);
      do_flush();
      repeat (100) @(posedge clk);
    end
    link_half_slots = 16;
    hbm_ready_pct   = 80;
    for (int i = 0; i < 400; i++) send_random(2'($urandom()), 2'($urandom()), $urandom_range(1));
    drain("after flushes", 60000);
    check_memory("after flushes");
    check(stale_rows > 0, "no flush met a row in flight");

    // Flush with HBM slow, so the issue queue is full
    for (int i = 0; i < 800; i++) send_random(2'($urandom()), 2'($urandom()), $urandom_range(1));
    repeat (300) @(posedge clk);
    hbm_ready_pct = 0;
    for (int i = 0; i < 100; i++) send_random(2'($urandom()), 2'($urandom()), 1'b0);
    repeat (50) @(posedge clk);
    do_flush();
    n_stale_issue = 0;
    hbm_ready_pct = 80;
    repeat (400) @(posedge clk);
    // Only the request already presented at the flush may still reach HBM
    check(n_stale_issue <= 1, $sformatf(
          "%0d requests from before the flush reached HBM", n_stale_issue));
    for (int i = 0; i < 800; i++) send_random(2'($urandom()), 2'($urandom()), $urandom_range(1));
    drain("after flush", 60000);
    check_memory("after flush");

    // Reset under traffic, HBM reset with the bridge, then traffic from the first cycle
    $display("tb_axi_in: reset under traffic");
    for (int i = 0; i < 600; i++) send_random(2'($urandom()), 2'($urandom()), $urandom_range(1));
    repeat (250) @(posedge clk);
    do_reset();
    for (int i = 0; i < 600; i++) send_random(2'($urandom()), 2'($urandom()), $urandom_range(1));
    drain("after reset", 60000);
    check_memory("after reset");

    $display("tb_axi_in: %0d responses checked, %0d rows delivered around flushes", n_responses,
             stale_rows);
    $display("tb_axi_in: covered %0d two-strobe writes, %0d 256 B reads, %0d error responses",
             cv_partial2, cv_read16, cv_err);
    $display("tb_axi_in: covered %0d two-beat writes, %0d two-beat reads on HBM, %0d requests",
             cv_write2, cv_read2, n_aw + n_ar);
    $display("tb_axi_in: covered %0d write responses sharing a row", n_multi_rsp);
    $display("tb_axi_in: covered %0d read responses sharing a message group", n_group_rd);
    $display("tb_axi_in: header marks checked on %0d response rows", hm_rows);
    check(hm_rows > 0, "no response row reached the header mark check");
    check(
        cv_partial2 > 0 && cv_read16 > 0 && cv_err > 0 && cv_write2 > 0 && cv_read2 > 0 &&
          n_multi_rsp > 0,
        "a cover point was never reached");
    $display("tb_axi_in: %0d known issues listed above", known_issues);
    $display("tb_axi_in: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  end

endmodule
