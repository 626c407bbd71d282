// Inbound bridge checker

module tbl_axi_in_chk (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic [35:0] cfg_class_limit,
    input logic cn_req_valid,
    input logic [2:0] cn_req_vc,
    input logic cn_req_ready,
    input logic cn_free_valid,
    input logic [2:0] cn_free_vc,
    input logic [4:0] cn_free_cnt,
    input logic [3:0] ib_src_valid,
    input logic [3:0] ib_src_ready,
    input logic [4095:0] ib_src_row,
    input logic [15:0] ib_src_nslots,
    input logic [3:0] ib_src_eom,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [3:0] m_axi_awid,
    input logic [47:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [1023:0] m_axi_wdata,
    input logic [127:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [3:0] m_axi_bid,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [3:0] m_axi_arid,
    input logic [47:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [3:0] m_axi_rid,
    input logic m_axi_rlast,
    input logic [3:0] iq_cnt,
    input logic bq_valid,
    input logic bq_read,
    input logic [1:0] dq_cnt,
    input logic tc_valid,
    input logic tc_write,
    input logic [7:0] tc_idle,
    input logic data_wait,
    input logic [8:0] fl_cnt,
    input logic [8:0] fl_resv,
    input logic dw_valid,
    input logic [7:0] dw_idx,
    input logic tk_valid,
    input logic [7:0] tk_txn,
    input logic [11:0] pf_cnt,
    input logic [3:0] cp_any,
    input logic [7:0] cp_image,
    input logic [3:0] cu_busy,
    input logic [7:0] cu_image,
    input logic [1:0] fl_bank,
    input logic [7:0] fl_head,
    input logic [3:0] bu_open,
    input logic [15:0] bu_key,
    input logic [35:0] cl_rows,
    input logic [35:0] rq_free,
    input logic [3:0] rq_write,
    input logic rq_take,
    input logic rq_want,
    input logic rq_head,
    input logic close_valid,
    input logic [4:0] close_nmsg,
    input logic [35:0] cl_cnt
);

  localparam int MAX_OUTSTANDING = 256;
  localparam int CLASS_ROWS = 192;

  // ---------------------------------------------------------------------------
  // HBM manager rules
  // ---------------------------------------------------------------------------

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(
      m_axi_awvalid,
      m_axi_awready,
      {
        m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
      }
  ))
  else $error("HBM AW: valid dropped or payload changed before ready");

  a_w_hold :
  assert property (p_hold(m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  else $error("HBM W: valid dropped or payload changed before ready");

  a_ar_hold :
  assert property (p_hold(
      m_axi_arvalid,
      m_axi_arready,
      {
        m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
      }
  ))
  else $error("HBM AR: valid dropped or payload changed before ready");

  // INCR bursts of 128 B beats inside one aligned 256 B block, so never across 4 KB
  function automatic bit burst_ok(input logic [47:0] addr, input logic [7:0] len,
                                  input logic [2:0] size, input logic [1:0] burst);
    logic [47:0] last;
    last = {addr[47:7], 7'd0} + 48'((int'(len) + 1) * 128) - 48'd1;
    return (size == 3'd7) && (burst == 2'b01) && (len <= 8'd1) && (last[47:12] == addr[47:12]) &&
        (last[47:8] == addr[47:8]);
  endfunction

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> burst_ok(
      m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
  ))
  else
    $error(
        "HBM AW: burst at %h len %0d crosses a 256 B block or is malformed",
        m_axi_awaddr,
        m_axi_awlen
    );

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> burst_ok(
      m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
  ))
  else
    $error(
        "HBM AR: burst at %h len %0d crosses a 256 B block or is malformed",
        m_axi_araddr,
        m_axi_arlen
    );

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_rready && !m_axi_bready &&
                   !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !cn_req_valid &&
                   (ib_src_valid == 4'd0))
  else $error("inbound bridge: handshake signal active in reset");

  // Note the limits of the last cycles, and which addresses are still presented
  localparam int LIMIT_LAG = 4;
  localparam int ACCEPTED_MAX = 8;
  int accepted[4];
  logic [8:0] limit_hist[LIMIT_LAG+1][4];
  logic aw_wait_q;
  logic ar_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
    end else begin
      aw_wait_q <= m_axi_awvalid && !m_axi_awready;
      ar_wait_q <= m_axi_arvalid && !m_axi_arready;
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      limit_hist[0][c] <= cfg_class_limit[9*c+:9];
      for (int k = 1; k <= LIMIT_LAG; k++) limit_hist[k][c] <= limit_hist[k-1][c];
    end
  end

  // WLAST on the beat that ends each burst, in address order
  int aw_beats_q[$];
  int w_beats_q[$];
  int w_beat = 0;
  int outstanding[4];
  int outstanding_all = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_beats_q.delete();
      w_beats_q.delete();
      w_beat = 0;
      outstanding = '{0, 0, 0, 0};
      outstanding_all = 0;
      accepted = '{0, 0, 0, 0};
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_beats_q.push_back(int'(m_axi_awlen) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat++;
        if (m_axi_wlast) begin
          w_beats_q.push_back(w_beat);
          w_beat = 0;
        end
      end
      while (aw_beats_q.size() > 0 && w_beats_q.size() > 0) begin
        int a;
        int w;
        a = aw_beats_q.pop_front();
        w = w_beats_q.pop_front();
        if (a != w) $error("HBM W: burst of %0d beats ended by WLAST after %0d", a, w);
      end
      if (w_beat > 2) $error("HBM W: %0d beats without WLAST", w_beat);

      // Outstanding transactions, overall and per class. A lowered limit applies to the
      // addresses first presented LIMIT_LAG cycles after it, except the transactions that
      // the bridge had taken on before, at most four in the issue queue and four open
      // write bursts. A closed write can sit between the parser and the issue queue, so
      // the allowance is kept until used. An address once presented is never withdrawn,
      // so only first presentations are judged.
      for (int c = 0; c < 4; c++) begin
        int lim;
        int first;
        lim = 0;
        for (int k = 0; k <= LIMIT_LAG; k++)
        if (int'(limit_hist[k][c]) > lim) lim = int'(limit_hist[k][c]);
        if (int'(limit_hist[0][c]) < int'(limit_hist[1][c])) accepted[c] = ACCEPTED_MAX;
        first = 0;
        if (m_axi_awvalid && !aw_wait_q && m_axi_awid[1:0] == 2'(c)) first++;
        if (m_axi_arvalid && !ar_wait_q && m_axi_arid[1:0] == 2'(c)) first++;
        while (first > 0 && outstanding[c] + first > lim && accepted[c] > 0) begin
          first--;
          accepted[c]--;
        end
        if (first > 0 && outstanding[c] + first > lim)
          $error(
              "HBM: class %0d presents an address with %0d outstanding, limit %0d",
              c,
              outstanding[c],
              lim
          );
      end
      if (m_axi_awvalid && m_axi_awready) begin
        outstanding[m_axi_awid[1:0]]++;
        outstanding_all++;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        outstanding[m_axi_arid[1:0]]++;
        outstanding_all++;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        outstanding[m_axi_bid[1:0]]--;
        outstanding_all--;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        outstanding[m_axi_rid[1:0]]--;
        outstanding_all--;
      end
      if (outstanding_all > MAX_OUTSTANDING)
        $error("HBM: %0d transactions outstanding", outstanding_all);
    end
  end

  // ---------------------------------------------------------------------------
  // Receive buffer and response sources
  // ---------------------------------------------------------------------------

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      cn_req_valid && !cn_req_ready |=> cn_req_valid && $stable(
      cn_req_vc
  ))
  else $error("consumer request dropped or changed before ready");

  a_req_vc :
  assert property (@(posedge clk) disable iff (!rst_n) cn_req_valid |-> cn_req_vc < 3'd4)
  else $error("consumer request for a response VC");

  a_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cn_free_valid |-> cn_free_vc < 3'd4 && cn_free_cnt != 5'd0)
  else $error("slot return for a response VC or of no slots");

  function automatic bit wr_row_ok(input logic [1023:0] row, input logic [3:0] n);
    for (int k = 0; k < 8; k++) begin
      if (k < int'(n) && (row[128*k+:2] != 2'd3 || row[128*k+6+:5] != 5'd0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  genvar c;
  generate
    for (c = 0; c < 4; c++) begin : g_src
      a_src_hold :
      assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
          ib_src_valid[c] && !ib_src_ready[c] |=> ib_src_valid[c] && $stable(
          {ib_src_row[1024*c+:1024], ib_src_nslots[4*c+:4], ib_src_eom[c]}
      ))
      else $error("response source %0d: valid dropped or row changed before ready", c);

      // A row of several messages carries write responses only, one header each
      logic first_row;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) first_row <= 1'b1;
        else if (lc_flush) first_row <= 1'b1;
        else if (ib_src_valid[c] && ib_src_ready[c]) first_row <= ib_src_eom[c];
      end

      a_src_wr_rows :
      assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
          ib_src_valid[c] && first_row && ib_src_row[1024*c+:2] == 2'd3 |-> ib_src_eom[c] &&
          wr_row_ok(
          ib_src_row[1024*c+:1024], ib_src_nslots[4*c+:4]
      ))
      else $error("response source %0d: row of write responses with another message", c);

      // A group of read responses stays within the largest message
      logic [5:0] group_slots;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) group_slots <= '0;
        else if (lc_flush) group_slots <= '0;
        else if (ib_src_valid[c] && ib_src_ready[c])
          group_slots <= ib_src_eom[c] ? 6'd0 : group_slots + 6'(ib_src_nslots[4*c+:4]);
      end

      a_src_group :
      assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
          ib_src_valid[c] |-> group_slots + 6'(ib_src_nslots[4*c+:4]) <= 6'd19)
      else $error("response source %0d: message group over 19 slots", c);

      a_src_rows :
      assert property (@(posedge clk) disable iff (!rst_n)
          ib_src_valid[c] |-> ib_src_nslots[4*c+:4] != 4'd0 && ib_src_nslots[4*c+:4] <= 4'd8 &&
          (ib_src_eom[c] || ib_src_nslots[4*c+:4] == 4'd8))
      else $error("response source %0d: row of %0d slots", c, ib_src_nslots[4*c+:4]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Internal queues
  // ---------------------------------------------------------------------------

  a_issue_queue :
  assert property (@(posedge clk) disable iff (!rst_n) iq_cnt <= 4'd4)
  else $error("issue queue over its depth");

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) bq_valid |-> iq_cnt < 4'd4)
  else $error("closed burst arrived at a full issue queue");

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) bq_valid && !bq_read |-> dq_cnt < 2'd2)
  else $error("closed write burst arrived at a full write data queue");

  // An idle write is closed with room for one burst only after its wait
  function automatic bit idle_ok(input logic [1:0] queued, input logic pending,
                                 input logic [7:0] idle, input logic wait_data);
    if (queued == 2'd0 && !pending) return 1'b1;
    if (int'(queued) + int'(pending) > 1) return 1'b0;
    return (idle >= 8'd31 && wait_data) || idle == 8'd255;
  endfunction

  wire write_pending = bq_valid && !bq_read;

  a_idle_close :
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) tc_valid && tc_write |-> idle_ok(
      dq_cnt, write_pending, tc_idle, data_wait
  ))
  else $error("idle write closed after %0d cycles with %0d bursts queued", tc_idle, dq_cnt);

  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n) fl_cnt <= 9'd256 && fl_resv <= fl_cnt)
  else $error("free index list: %0d free, %0d reserved", fl_cnt, fl_resv);

  a_desc_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid && tk_valid |-> dw_idx[1:0] != tk_txn[1:0])
  else $error("descriptor bank %0d written and read in one cycle", dw_idx[1:0]);

  a_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) fl_bank == fl_head[1:0])
  else $error("registered bank of the next free index is %0d, index %0d", fl_bank, fl_head);

  // Every source port and class has at most one open burst
  function automatic bit keys_unique(input logic [3:0] open, input logic [15:0] key);
    for (int a = 0; a < 4; a++)
    for (int b = a + 1; b < 4; b++)
    if (open[a] && open[b] && key[4*a+:4] == key[4*b+:4]) return 1'b0;
    return 1'b1;
  endfunction

  a_open_unique :
  assert property (@(posedge clk) disable iff (!rst_n) keys_unique(bu_open, bu_key))
  else $error("two open bursts of one source port and class");

  a_read_take :
  assert property (@(posedge clk) disable iff (!rst_n) rq_take |-> rq_want && rq_head && !lc_flush)
  else $error("read queues: a read issued without a wanted head");

  genvar q;
  generate
    for (q = 0; q < 4; q++) begin : g_pf
      a_read_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(rq_free[9*q+:9]) <= 256 && (rq_write[q] -> rq_free[9*q+:9] != 9'd0))
      else $error("read queue of port %0d: %0d free entries", q, rq_free[9*q+:9]);

      a_class_rows :
      assert property (@(posedge clk) disable iff (!rst_n) int'(cl_rows[9*q+:9]) <= CLASS_ROWS)
      else $error("class %0d holds %0d staging rows", q, cl_rows[9*q+:9]);

      a_prefetch :
      assert property (@(posedge clk) disable iff (!rst_n) pf_cnt[3*q+:3] <= 3'd4)
      else $error("response class %0d: descriptor queue over its depth", q);

      a_image_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          cp_any[q] && cu_busy[q] |-> cp_image[2*q+:2] != cu_image[2*q+:2])
      else $error("response class %0d: staging beat lands in the image being sent", q);
    end
  endgenerate

  // Count merged bursts, and each time a class reaches its limit or its staging rows
  longint unsigned cover_merged = 0;
  longint unsigned cover_at_limit = 0;
  longint unsigned cover_staging_full = 0;
  longint unsigned cover_idle_close = 0;
  longint unsigned cover_late_close = 0;
  logic [3:0] at_limit, at_limit_q;
  logic [3:0] staging_full, staging_full_q;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      at_limit[c] = cfg_class_limit[9*c+:9] != 9'd0 && cl_cnt[9*c+:9] >= cfg_class_limit[9*c+:9];
      staging_full[c] = int'(cl_rows[9*c+:9]) + 2 > CLASS_ROWS;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      at_limit_q <= '0;
      staging_full_q <= '0;
    end else begin
      at_limit_q <= at_limit;
      staging_full_q <= staging_full;
      if (close_valid && close_nmsg > 5'd1) cover_merged <= cover_merged + 1;
      if (tc_valid && tc_write && !lc_flush) cover_idle_close <= cover_idle_close + 1;
      if (tc_valid && tc_write && !lc_flush && (dq_cnt != 2'd0 || write_pending))
        cover_late_close <= cover_late_close + 1;
      cover_at_limit <= cover_at_limit + 64'($countones(at_limit & ~at_limit_q));
      cover_staging_full <= cover_staging_full + 64'($countones(staging_full & ~staging_full_q));
    end
  end

  final
    $display(
        "COVER %m: %0d merged bursts, %0d times a class at its outstanding limit, %0d times a class with its staging rows full",
        cover_merged,
        cover_at_limit,
        cover_staging_full
    );

  final
    $display(
        "COVER %m: %0d idle write closes, %0d of them with room for one burst only",
        cover_idle_close,
        cover_late_close
    );

endmodule

bind tbl_axi_in tbl_axi_in_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lc_flush(lc_flush),
    .cfg_class_limit(cfg_class_limit),
    .cn_req_valid(cn_req_valid),
    .cn_req_vc(cn_req_vc),
    .cn_req_ready(cn_req_ready),
    .cn_free_valid(cn_free_valid),
    .cn_free_vc(cn_free_vc),
    .cn_free_cnt(cn_free_cnt),
    .ib_src_valid(ib_src_valid),
    .ib_src_ready(ib_src_ready),
    .ib_src_row(ib_src_row),
    .ib_src_nslots(ib_src_nslots),
    .ib_src_eom(ib_src_eom),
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
    .m_axi_rlast(m_axi_rlast),
    .iq_cnt({1'b0, u_issue.iq_cnt_q}),
    .bq_valid(bq_valid),
    .bq_read(bq_read),
    .dq_cnt(u_issue.dq_cnt_q),
    .tc_valid(u_req.tc_valid),
    .tc_write(!u_req.u_open.bu_read_q[u_req.tc_slot]),
    .tc_idle(u_req.u_open.bu_idle_q[u_req.tc_slot]),
    .data_wait(u_req.pr_wait_data_q),
    .fl_cnt(u_txn.fl_cnt_q),
    .fl_resv(u_txn.fl_resv_q),
    .dw_valid(dw_valid),
    .dw_idx(dw_idx),
    .tk_valid(tk_valid),
    .tk_txn(tk_txn),
    .pf_cnt({
      u_rsp.g_em[3].pf_cnt_q, u_rsp.g_em[2].pf_cnt_q, u_rsp.g_em[1].pf_cnt_q, u_rsp.g_em[0].pf_cnt_q
    }),
    .cp_any({
      |u_rsp.g_em[3].cp_valid_q,
      |u_rsp.g_em[2].cp_valid_q,
      |u_rsp.g_em[1].cp_valid_q,
      |u_rsp.g_em[0].cp_valid_q
    }),
    .cp_image({
      u_rsp.g_em[3].cp_image_q,
      u_rsp.g_em[2].cp_image_q,
      u_rsp.g_em[1].cp_image_q,
      u_rsp.g_em[0].cp_image_q
    }),
    .cu_busy({
      u_rsp.g_em[3].cu_state_q != 2'd0,
      u_rsp.g_em[2].cu_state_q != 2'd0,
      u_rsp.g_em[1].cu_state_q != 2'd0,
      u_rsp.g_em[0].cu_state_q != 2'd0
    }),
    .cu_image({
      u_rsp.g_em[3].cu_image_q,
      u_rsp.g_em[2].cu_image_q,
      u_rsp.g_em[1].cu_image_q,
      u_rsp.g_em[0].cu_image_q
    }),
    .fl_bank(fl_head_bank),
    .fl_head(fl_head0),
    .bu_open(u_req.u_open.bu_open_q),
    .bu_key({
      u_req.u_open.bu_port_q[3],
      u_req.u_open.bu_class_q[3],
      u_req.u_open.bu_port_q[2],
      u_req.u_open.bu_class_q[2],
      u_req.u_open.bu_port_q[1],
      u_req.u_open.bu_class_q[1],
      u_req.u_open.bu_port_q[0],
      u_req.u_open.bu_class_q[0]
    }),
    .cl_rows({u_txn.cl_row_q[3], u_txn.cl_row_q[2], u_txn.cl_row_q[1], u_txn.cl_row_q[0]}),
    .rq_free({
      u_rdq.g_port[3].fr_cnt_q,
      u_rdq.g_port[2].fr_cnt_q,
      u_rdq.g_port[1].fr_cnt_q,
      u_rdq.g_port[0].fr_cnt_q
    }),
    .rq_write(u_rdq.bk_write),
    .rq_take(is_take),
    .rq_want(is_want),
    .rq_head(u_rdq.hd_valid_q[u_rdq.wn_list]),
    .close_valid(pa_close),
    .close_nmsg(pa_nmsg),
    .cl_cnt({u_txn.cl_cnt_q[3], u_txn.cl_cnt_q[2], u_txn.cl_cnt_q[1], u_txn.cl_cnt_q[0]})
);
