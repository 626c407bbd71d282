// Outbound bridge checker

module tbl_axi_out_chk (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic [3:0] s_axi_awvalid,
    input logic [3:0] s_axi_awready,
    input logic [23:0] s_axi_awid,
    input logic [191:0] s_axi_awaddr,
    input logic [31:0] s_axi_awlen,
    input logic [3:0] s_axi_wvalid,
    input logic [3:0] s_axi_wready,
    input logic [3:0] s_axi_wlast,
    input logic [3:0] s_axi_bvalid,
    input logic [3:0] s_axi_bready,
    input logic [23:0] s_axi_bid,
    input logic [7:0] s_axi_bresp,
    input logic [3:0] s_axi_arvalid,
    input logic [3:0] s_axi_arready,
    input logic [23:0] s_axi_arid,
    input logic [191:0] s_axi_araddr,
    input logic [31:0] s_axi_arlen,
    input logic [3:0] s_axi_rvalid,
    input logic [3:0] s_axi_rready,
    input logic [23:0] s_axi_rid,
    input logic [2047:0] s_axi_rdata,
    input logic [7:0] s_axi_rresp,
    input logic [3:0] s_axi_rlast,
    input logic [15:0] ob_src_valid,
    input logic [15:0] ob_src_ready,
    input logic [16383:0] ob_src_row,
    input logic [63:0] ob_src_nslots,
    input logic [15:0] ob_src_eom,
    input logic cn_req_valid,
    input logic [2:0] cn_req_vc,
    input logic cn_req_ready,
    input logic cn_free_valid,
    input logic [2:0] cn_free_vc,
    input logic [4:0] cn_free_cnt
);

  // Every ready and valid output is low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      assert ({s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid} == '0)
      else
        $error(
            "axi_out: ready or valid output high in reset: awready %b wready %b arready %b bvalid %b rvalid %b",
            s_axi_awready,
            s_axi_wready,
            s_axi_arready,
            s_axi_bvalid,
            s_axi_rvalid
        );
      assert ({ob_src_valid, cn_req_valid, cn_free_valid} == '0)
      else $error("axi_out: source or consumer valid high in reset");
    end
  end

  genvar p;
  generate
    for (p = 0; p < 4; p++) begin : g_port

      // Manager side: address and data held until taken
      a_aw_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_axi_awvalid[p] && !s_axi_awready[p] |=> s_axi_awvalid[p] &&
          $stable(
          s_axi_awid[6*p+:6]
      ) && $stable(
          s_axi_awaddr[48*p+:48]
      ) && $stable(
          s_axi_awlen[8*p+:8]
      ));
      a_w_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_axi_wvalid[p] && !s_axi_wready[p] |=> s_axi_wvalid[p] && $stable(
          s_axi_wlast[p]
      ));
      a_ar_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_axi_arvalid[p] && !s_axi_arready[p] |=> s_axi_arvalid[p] &&
          $stable(
          s_axi_arid[6*p+:6]
      ) && $stable(
          s_axi_araddr[48*p+:48]
      ) && $stable(
          s_axi_arlen[8*p+:8]
      ));

      // Subordinate side: responses held until taken
      a_b_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_axi_bvalid[p] && !s_axi_bready[p] |=> s_axi_bvalid[p] &&
          $stable(
          s_axi_bid[6*p+:6]
      ) && $stable(
          s_axi_bresp[2*p+:2]
      ));
      a_r_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_axi_rvalid[p] && !s_axi_rready[p] |=> s_axi_rvalid[p] &&
          $stable(
          s_axi_rid[6*p+:6]
      ) && $stable(
          s_axi_rresp[2*p+:2]
      ) && $stable(
          s_axi_rlast[p]
      ) && $stable(
          s_axi_rdata[512*p+:512]
      ));

      // Count bursts and beats per ID
      int unsigned r_len_q[64][$];
      int unsigned r_left[64];
      int unsigned w_open[64];
      int unsigned w_len_q[$];
      int unsigned w_seen;
      int unsigned w_early_q[$];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int i = 0; i < 64; i++) begin
            r_len_q[i].delete();
            r_left[i] = 0;
            w_open[i] = 0;
          end
          w_len_q.delete();
          w_seen = 0;
          w_early_q.delete();
        end else begin
          if (s_axi_arvalid[p] && s_axi_arready[p]) begin
            r_len_q[s_axi_arid[6*p+:6]].push_back(s_axi_arlen[8*p+:8] + 1);
          end
          if (s_axi_awvalid[p] && s_axi_awready[p]) begin
            w_open[s_axi_awid[6*p+:6]]++;
            w_len_q.push_back(s_axi_awlen[8*p+:8] + 1);
          end
          if (s_axi_rvalid[p] && s_axi_rready[p]) begin
            automatic int id = s_axi_rid[6*p+:6];
            if (r_left[id] == 0) begin
              assert (r_len_q[id].size() > 0)
              else $error("axi_out port %0d: R beat for ID %0d with no read open", p, id);
              if (r_len_q[id].size() > 0) r_left[id] = r_len_q[id].pop_front();
            end
            if (r_left[id] > 0) begin
              assert (s_axi_rlast[p] == (r_left[id] == 1))
              else
                $error(
                    "axi_out port %0d: RLAST wrong for ID %0d, %0d beats left", p, id, r_left[id]
                );
              r_left[id]--;
            end
          end
          if (s_axi_bvalid[p] && s_axi_bready[p]) begin
            automatic int id = s_axi_bid[6*p+:6];
            assert (w_open[id] > 0)
            else $error("axi_out port %0d: B for ID %0d with no write open", p, id);
            if (w_open[id] > 0) w_open[id]--;
          end
          // Match W bursts with AW lengths in order; W may run ahead of its AW
          if (s_axi_wvalid[p] && s_axi_wready[p]) begin
            w_seen++;
            if (s_axi_wlast[p]) begin
              w_early_q.push_back(w_seen);
              w_seen = 0;
            end
          end
          while (w_early_q.size() > 0 && w_len_q.size() > 0) begin
            automatic int unsigned beats = w_early_q.pop_front();
            automatic int unsigned expected = w_len_q.pop_front();
            assert (beats == expected)
            else
              $error(
                  "axi_out port %0d: WLAST after %0d beats, AWLEN gives %0d", p, beats, expected
              );
          end
        end
      end

      // One source of a port at a time
      a_src_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ob_src_valid[4*p+:4]));
    end
  endgenerate

  genvar s;
  generate
    for (s = 0; s < 16; s++) begin : g_src
      logic in_msg;

      // Rows held until taken; a flush may withdraw them
      a_row_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          ob_src_valid[s] && !ob_src_ready[s] && !lc_flush |=> ob_src_valid[s] &&
          $stable(
          ob_src_row[1024*s+:1024]
      ) && $stable(
          ob_src_nslots[4*s+:4]
      ) && $stable(
          ob_src_eom[s]
      ));
      a_row_nslots :
      assert property (@(posedge clk) disable iff (!rst_n)
          ob_src_valid[s] |-> ob_src_nslots[4*s+:4] >= 4'd1 && ob_src_nslots[4*s+:4] <= 4'd8 &&
          (ob_src_eom[s] || ob_src_nslots[4*s+:4] == 4'd8));

      // A message starts with a header on the source's own VC
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_msg <= 1'b0;
        end else if (lc_flush) begin
          in_msg <= 1'b0;
        end else if (ob_src_valid[s] && ob_src_ready[s]) begin
          if (!in_msg) begin
            assert (ob_src_row[1024*s+2+:3] == 3'(s % 4))
            else $error("axi_out source %0d: header VC %0d", s, ob_src_row[1024*s+2+:3]);
            assert (ob_src_row[1024*s+12+:2] == 2'(s / 4))
            else $error("axi_out source %0d: header port %0d", s, ob_src_row[1024*s+12+:2]);
          end
          in_msg <= !ob_src_eom[s];
        end
      end
    end
  endgenerate

  // Consumer requests
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cn_req_valid && !cn_req_ready && !lc_flush |=> lc_flush || (cn_req_valid && $stable(
      cn_req_vc
  )));
  a_req_vc :
  assert property (@(posedge clk) disable iff (!rst_n) cn_req_valid |-> cn_req_vc[2]);
  a_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cn_free_valid |-> cn_free_vc[2] && cn_free_cnt != 5'd0);

endmodule

bind tbl_axi_out tbl_axi_out_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lc_flush     (lc_flush),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awid   (s_axi_awid),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_wlast  (s_axi_wlast),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bid    (s_axi_bid),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_arid   (s_axi_arid),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .ob_src_valid (ob_src_valid),
    .ob_src_ready (ob_src_ready),
    .ob_src_row   (ob_src_row),
    .ob_src_nslots(ob_src_nslots),
    .ob_src_eom   (ob_src_eom),
    .cn_req_valid (cn_req_valid),
    .cn_req_vc    (cn_req_vc),
    .cn_req_ready (cn_req_ready),
    .cn_free_valid(cn_free_valid),
    .cn_free_vc   (cn_free_vc),
    .cn_free_cnt  (cn_free_cnt)
);

// Response order checker
module tbl_axi_out_order_chk #(
    parameter integer TAG_W   = 8,
    parameter integer NUM_TAG = 256
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_TAG-1:0] tag_done,
    input logic rdy_valid,
    input logic [TAG_W-1:0] rdy_tag,
    input logic rdy_pop,
    input logic [6:0] ready_count,
    input logic [10:0] release_now,
    input logic [10:0] release_staged,
    input logic [3:0] staged_count,
    input logic [10:0] rank_staged[11],
    input logic [10:0] place_full,
    input logic rt_valid,
    input logic [TAG_W-1:0] rt_tag,
    input logic [TAG_W-1:0] taken,
    input logic append,
    input logic [TAG_W-1:0] link_at
);

  // The piece retired is the one taken last from the ready queue
  a_retire_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rt_valid |-> rt_tag == taken);

  // The ready queue and the released pieces on their way to it hold at most one piece per ID
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 7'(ready_count + $countones(
      release_now
  ) + staged_count) - 7'(rdy_pop && rdy_valid) <= 7'd64);

  // The staged releases fill the first places of the queue, each place from exactly one
  a_staged_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(release_staged) == staged_count);
  a_places_counted :
  assert property (@(posedge clk) disable iff (!rst_n) place_full == 11'((12'd1 << staged_count) - 12'd1));

  for (genvar l = 0; l < 11; l++) begin : g_release
    a_release_one_place :
    assert property (@(posedge clk) disable iff (!rst_n) release_staged[l] ? $onehot(
        rank_staged[l]
    ) : rank_staged[l] == 11'd0);
  end

  for (genvar d = 0; d < 11; d++) begin : g_place
    logic [10:0] takers;
    always_comb for (int l = 0; l < 11; l++) takers[l] = rank_staged[l][d];
    a_place_one_release :
    assert property (@(posedge clk) disable iff (!rst_n) place_full[d] ? $onehot(
        takers
    ) : takers == 11'd0);
  end

  // Only answered pieces are released
  a_released_done :
  assert property (@(posedge clk) disable iff (!rst_n) rdy_valid |-> tag_done[rdy_tag]);

  // Count pops of a piece in the cycle a new piece is linked behind it
  // The next piece is then taken from the link being written, not from the next-tag array.
  wire pop_at_link = rdy_pop && rdy_valid && append && (link_at == rdy_tag);
  int unsigned pops_at_link = 0;
  always @(posedge clk) begin
    if (rst_n && pop_at_link) pops_at_link <= pops_at_link + 1;
  end

  c_pop_at_link :
  cover property (@(posedge clk) disable iff (!rst_n) pop_at_link);

endmodule

bind tbl_axi_out_order tbl_axi_out_order_chk #(
    .TAG_W  (TAG_W),
    .NUM_TAG(NUM_TAG)
) u_order_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tag_done      (tag_done),
    .rdy_valid     (rdy_valid),
    .rdy_tag       (rdy_tag),
    .rdy_pop       (rdy_pop),
    .ready_count   (ord_ready_count_q),
    .release_now   (ord_release),
    .release_staged(ord_release_s1),
    .staged_count  (ord_release_total),
    .rank_staged   (ord_release_rank),
    .place_full    (ord_place_full),
    .rt_valid      (retire_valid),
    .rt_tag        (retire_tag),
    .taken         (ord_taken_q),
    .append        (ord_append),
    .link_at       (ord_link_at)
);

// Response consumer checker

module tbl_axi_out_rsp_chk (
    input logic clk,
    input logic rst_n,
    input logic [15:0] wb_valid_q,
    input logic [7:0] wb_keep_q,
    input logic [31:0] wb_banks_q,
    input logic [3:0] wb_c_banks_q,
    input logic [1:0] wb_c_port_q,
    input logic [1023:0] wb_row_q
);

  // Count the writers of every bank in the write stage
  logic [3:0] writers[16];
  always_comb begin
    for (int p = 0; p < 4; p++) begin
      for (int q = 0; q < 4; q++) begin
        writers[4*p+q] = 4'(wb_c_banks_q[q] && (wb_c_port_q == 2'(p)));
        for (int k = 0; k < 8; k++) begin
          writers[4*p+q] += 4'(wb_keep_q[k] && wb_banks_q[4*k+q] &&
                               (wb_row_q[128*k+12+:2] == 2'(p)));
        end
      end
    end
  end

  genvar b;
  generate
    for (b = 0; b < 16; b++) begin : g_bank
      // A bank of a port takes one writer in a pass
      a_one_writer :
      assert property (@(posedge clk) disable iff (!rst_n)
          (wb_valid_q != 16'd0) |-> (writers[b] <= 4'd1) && (wb_valid_q[b] == (writers[b] != 4'd0)));
    end
  endgenerate

endmodule

bind tbl_axi_out_rsp tbl_axi_out_rsp_chk u_rsp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .wb_valid_q  (wb_valid),
    .wb_keep_q   (wb_keep),
    .wb_banks_q  (wb_banks),
    .wb_c_banks_q(wb_c_banks),
    .wb_c_port_q (wb_c_port),
    .wb_row_q    (wb_row)
);

// Response free checker
module tbl_axi_out_rsp_free_chk (
    input logic clk,
    input logic rst_n,
    input logic [71:0] fr_acc
);

  // The parse holds before a free count can pass its bound of 255 plus four passes of 39 slots
  genvar f;
  generate
    for (f = 0; f < 8; f++) begin : g_acc
      a_acc_bound :
      assert property (@(posedge clk) disable iff (!rst_n) fr_acc[9*f+:9] <= 9'd411);
    end
  endgenerate

endmodule

bind tbl_axi_out_rsp_free tbl_axi_out_rsp_free_chk u_free_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fr_acc({
      fr_acc_q[7],
      fr_acc_q[6],
      fr_acc_q[5],
      fr_acc_q[4],
      fr_acc_q[3],
      fr_acc_q[2],
      fr_acc_q[1],
      fr_acc_q[0]
    })
);

// Write class checker
module tbl_axi_out_port_chk (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic wr_sent,
    input logic [1:0] wr_class,
    input logic [5:0] wp_id,
    input logic [9:0] wt_alloc_tag,
    input logic [7:0] wc_valid,
    input logic [79:0] wc_tag,
    input logic drain_valid,
    input logic [5:0] drain_id
);

  // Count each ID's unanswered pieces. A flush answers them all.
  logic [1023:0] tag_open;
  logic [5:0] tag_id[1024];
  int unsigned id_open[64];
  logic [1:0] id_class[64];
  int unsigned sends_at_drain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_open = '0;
      for (int i = 0; i < 64; i++) id_open[i] = 0;
    end else begin
      for (int l = 0; l < 8; l++) begin
        if (wc_valid[l] && tag_open[wc_tag[10*l+:10]]) begin
          tag_open[wc_tag[10*l+:10]] = 1'b0;
          id_open[tag_id[wc_tag[10*l+:10]]]--;
        end
      end
      if (wr_sent) begin
        a_same_class :
        assert (id_open[wp_id] == 0 || wr_class == id_class[wp_id])
        else
          $error(
              "axi_out: write of ID %0d sent on class %0d while %0d pieces on class %0d are unanswered",
              wp_id,
              wr_class,
              id_open[wp_id],
              id_class[wp_id]
          );
        if (drain_valid && drain_id == wp_id) sends_at_drain++;
        tag_open[wt_alloc_tag] = 1'b1;
        tag_id[wt_alloc_tag]   = wp_id;
        id_open[wp_id]++;
        id_class[wp_id] = wr_class;
      end
      if (lc_flush) begin
        tag_open = '0;
        for (int i = 0; i < 64; i++) id_open[i] = 0;
      end
    end
  end

endmodule

bind tbl_axi_out_port tbl_axi_out_port_chk u_port_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lc_flush    (lc_flush),
    .wr_sent     (wr_sent),
    .wr_class    (wr_class),
    .wp_id       (wp_id),
    .wt_alloc_tag(wt_alloc_tag),
    .wc_valid    (wc_valid),
    .wc_tag      (wc_tag),
    .drain_valid (wt_drain_valid),
    .drain_id    (wt_drain_id)
);

// Response scan request order checker
module tbl_axi_out_rsp_scan_chk (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic [3:0] avail,
    input logic cn_req_valid,
    input logic [2:0] cn_req_vc,
    input logic cn_req_ready
);

  // Return the first available VC after the given one, wrapping back to it
  function automatic logic [1:0] rr_after(input logic [1:0] last, input logic [3:0] vcs);
    rr_after = last;
    for (int step = 4; step >= 1; step--) begin
      if (vcs[(int'(last)+step)%4]) rr_after = 2'((int'(last) + step) % 4);
    end
  endfunction

  function automatic logic [1:0] lowest(input logic [3:0] vcs);
    lowest = 2'd0;
    for (int v = 3; v >= 0; v--) begin
      if (vcs[v]) lowest = 2'(v);
    end
  endfunction

  wire req_take = cn_req_valid && cn_req_ready;

  // Track the last VC taken and the pick for the next cycle
  // A take in the flush cycle is dropped with its answer, and the pick made before the flush
  // stays, because the scan decides a cycle ahead and a flush cancels that decision.
  logic [1:0] last_taken;
  logic [1:0] rr_pick;
  logic req_held;
  logic [1:0] held_vc;
  logic after_empty;
  int unsigned kept_picks = 0;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_taken <= 2'd3;
      rr_pick <= 2'd0;
      req_held <= 1'b0;
      held_vc <= 2'd0;
      after_empty <= 1'b0;
    end else if (lc_flush) begin
      req_held <= 1'b0;
      after_empty <= 1'b0;
    end else begin
      if (req_take) last_taken <= cn_req_vc[1:0];
      rr_pick <= rr_after(req_take ? cn_req_vc[1:0] : last_taken, avail);
      req_held <= cn_req_valid && !cn_req_ready;
      held_vc <= cn_req_vc[1:0];
      after_empty <= !cn_req_valid && ($countones(avail) >= 2);
    end
  end

  // Count requests picked after a cycle with no request and two or more VCs available
  always_ff @(posedge clk) begin
    if (rst_n && !lc_flush && cn_req_valid && !req_held && after_empty)
      kept_picks <= kept_picks + 1;
  end

  // An unanswered request keeps its VC
  a_req_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      cn_req_valid && req_held |-> cn_req_vc[1:0] == held_vc);

  // A new request takes the round-robin pick while it still has a row
  a_req_rr :
  assert property (@(posedge clk) disable iff (!rst_n)
      cn_req_valid && !req_held && avail[rr_pick] |-> cn_req_vc[1:0] == rr_pick)
  else
    $error(
        "axi_out: request for VC %0d, round robin gives VC %0d",
        $sampled(
            cn_req_vc
        ),
        3'd4 + $sampled(
            rr_pick
        )
    );

  // Otherwise the lowest available VC is asked for
  a_req_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      cn_req_valid && !req_held && !avail[rr_pick] |-> cn_req_vc[1:0] == lowest(
      avail
  ));

  c_req_after_empty :
  cover property (@(posedge clk) disable iff (!rst_n) cn_req_valid && !req_held && after_empty);

endmodule

bind tbl_axi_out_rsp_scan tbl_axi_out_rsp_scan_chk u_scan_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lc_flush    (lc_flush),
    .avail       (rb_vc_avail[7:4]),
    .cn_req_valid(cn_req_valid),
    .cn_req_ready(cn_req_ready),
    .cn_req_vc   (cn_req_vc)
);
