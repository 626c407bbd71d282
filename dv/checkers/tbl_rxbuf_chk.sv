// Receive buffer checker

module tbl_rxbuf_chk #(
    parameter int NCONS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic [NCONS-1:0] cn_req_valid,
    input logic [NCONS*3-1:0] cn_req_vc,
    input logic [NCONS-1:0] cn_req_ready,
    input logic [7:0] rb_vc_avail,
    input logic [NCONS-1:0] rb_rsp_valid,
    input logic [NCONS*3-1:0] rb_rsp_vc,
    input logic [NCONS*3-1:0] rb_rsp_first,
    input logic [NCONS*4-1:0] rb_rsp_count,
    input logic wq_drop,
    input logic [4:0] wq_count,
    input logic [6:0] unwritten,
    input logic [23:0] tail_cnt,
    input logic wr_en,
    input logic [2:0] wr_vc,
    input logic [9:0] wr_id,
    input logic [3:0] wr_bank_oh,
    input logic [3:0] rd_en,
    input logic [31:0] rd_row,
    input logic [11:0] rd_vc,
    input logic [7:0] ram_nz,
    input logic [9:0] head[8],
    input logic [9:0] head_next[8],
    input logic [7:0] head_next_new,
    input logic [9:0] last[8],
    input logic [10:0] ram_rows[8],
    input logic [10:0] ram_rows_inc[8],
    input logic [10:0] ram_rows_dec[8],
    input logic [35:0] free_count,
    input logic [16*13-1:0] occ
);

  localparam int ROWS = 1024;

  // Track the owner of each row (8 + VC, or zero when free)
  logic [3:0] owner[ROWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < ROWS; r++) owner[r] <= 4'd0;
    end else if (lc_flush) begin
      for (int r = 0; r < ROWS; r++) owner[r] <= 4'd0;
    end else begin
      for (int b = 0; b < 4; b++) begin
        if (rd_en[b]) owner[{b[1:0], rd_row[8*b+:8]}] <= 4'd0;
      end
      if (wr_en) owner[wr_id] <= {1'b1, wr_vc};
    end
  end

  // Sum rows held by the lists and by the free lists
  logic [11:0] rows_listed;
  logic [11:0] rows_free;

  always_comb begin
    rows_listed = '0;
    rows_free   = '0;
    for (int v = 0; v < 8; v++) rows_listed += {1'b0, ram_rows[v]};
    for (int b = 0; b < 4; b++) rows_free += {3'b0, free_count[9*b+:9]};
  end

  // Write queue
  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !wq_drop);
  a_wq_count :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count <= 5'd11);

  // Slots not yet written to a bank
  logic [6:0] tail_slots;

  always_comb begin
    tail_slots = '0;
    for (int v = 0; v < 8; v++) tail_slots += {4'b0, tail_cnt[3*v+:3]};
  end

  a_unwritten_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, unwritten} == {wq_count, 3'b000} + {1'b0, tail_slots});

  // Rows and lists
  a_alloc_free_row :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && !lc_flush |-> owner[wr_id] == 4'd0);
  a_rows_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) rows_listed + rows_free == 12'(ROWS));

  // Count the rows each bank has handed out and not yet taken back
  logic [8:0] bank_held[4];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 4; b++) bank_held[b] <= 9'd0;
    end else begin
      for (int b = 0; b < 4; b++) begin
        bank_held[b] <= lc_flush ? 9'd0 : bank_held[b] + 9'(wr_bank_oh[b]) - 9'(rd_en[b]);
      end
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_bank
    a_bank_rows_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_count[9*b+:9] + bank_held[b] == 9'd256);
    a_read_owned_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_en[b] && !lc_flush |-> owner[{b[1:0], rd_row[8*b+:8]}] == {1'b1, rd_vc[3*b+:3]});
    a_one_op_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) !(rd_en[b] && wr_bank_oh[b]));
  end

  for (genvar v = 0; v < 8; v++) begin : g_vc
    a_head_in_list :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_nz[v] |-> owner[head[v]] == {1'b1, 3'(v)} && owner[last[v]] == {1'b1, 3'(v)});
    a_next_new_written :
    assert property (@(posedge clk) disable iff (!rst_n) head_next_new[v] && $past(
        !lc_flush
    ) |-> $past(
        wr_en && wr_vc == 3'(v)
    ));
    a_next_in_list :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_rows[v] > 11'd1 |-> owner[head_next[v]] == {1'b1, 3'(v)} && head_next[v] != head[v]);
    a_rows_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_rows_inc[v] == ram_rows[v] + 11'd1 && ram_rows_dec[v] == ram_rows[v] - 11'd1);
    a_rows_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) ram_nz[v] == (ram_rows[v] != 11'd0));
  end

  // Consumer handshakes and responses
  for (genvar g = 0; g < NCONS; g++) begin : g_cons
    wire accept = cn_req_valid[g] && cn_req_ready[g];
    logic [1:0] acc_hist;
    logic [5:0] vc_hist;

    // Keep the last two accepts in flops. Verilator 5.052 gave false failures
    // with $past of this combinational term, so the history is explicit.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_hist <= 2'b00;
        vc_hist  <= '0;
      end else begin
        acc_hist <= {acc_hist[0], accept};
        vc_hist  <= {vc_hist[2:0], cn_req_vc[3*g+:3]};
      end
    end

    // A waiting request may be dropped in a flush cycle, and only then
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        cn_req_valid[g] && !cn_req_ready[g] && !lc_flush |=> cn_req_valid[g] || lc_flush);
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        cn_req_valid[g] && !cn_req_ready[g] && !lc_flush |=>
        $stable(
        cn_req_vc[3*g+:3]
    ) || (lc_flush && !cn_req_valid[g]));
    a_accept_avail :
    assert property (@(posedge clk) disable iff (!rst_n) accept |-> rb_vc_avail[cn_req_vc[3*g+:3]]);
    a_rsp_latency :
    assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##2 rb_rsp_valid[g]);
    a_rsp_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        rb_rsp_valid[g] |-> acc_hist[1] && rb_rsp_vc[3*g+:3] == vc_hist[5:3])
    else $error("group %0d: response without a request two cycles before", g);
    a_rsp_in_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        rb_rsp_valid[g] |-> rb_rsp_count[4*g+:4] != 4'd0 &&
        {1'b0, rb_rsp_first[3*g+:3]} + rb_rsp_count[4*g+:4] <= 4'd8);

    a_vc_in_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        cn_req_valid[g] |-> int'(cn_req_vc[3*g+:3]) / (8 / NCONS) == g);
  end

  // Count each time a VC comes to hold slots of both pools, and the write queue passes four rows
  longint unsigned cover_both_pools = 0;
  longint unsigned cover_wq_over_four = 0;
  logic [7:0] both_pools, both_pools_q;
  logic wq_over_four_q;

  always_comb begin
    for (int v = 0; v < 8; v++) both_pools[v] = occ[26*v+:13] != 13'd0 && occ[26*v+13+:13] != 13'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      both_pools_q   <= '0;
      wq_over_four_q <= 1'b0;
    end else begin
      both_pools_q <= both_pools;
      wq_over_four_q <= wq_count > 5'd4;
      cover_both_pools <= cover_both_pools + 64'($countones(both_pools & ~both_pools_q));
      if (wq_count > 5'd4 && !wq_over_four_q) cover_wq_over_four <= cover_wq_over_four + 1;
    end
  end

  final
    $display(
        "COVER %m: %0d times a VC charged both pools, %0d times the row-write queue over four rows",
        cover_both_pools,
        cover_wq_over_four
    );

endmodule

bind tbl_rxbuf tbl_rxbuf_chk #(
    .NCONS(NCONS)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lc_flush     (lc_flush),
    .cn_req_valid (cn_req_valid),
    .cn_req_vc    (cn_req_vc),
    .cn_req_ready (cn_req_ready),
    .rb_vc_avail  (rb_vc_avail),
    .rb_rsp_valid (rb_rsp_valid),
    .rb_rsp_vc    (rb_rsp_vc),
    .rb_rsp_first (rb_rsp_first),
    .rb_rsp_count (rb_rsp_count),
    .wq_drop      (rb_wq_drop),
    .wq_count     (rb_wq_count),
    .unwritten    (rb_unwritten),
    .tail_cnt     (rb_tail_cnt),
    .wr_en        (rb_wr_en),
    .wr_vc        (rb_wq_vc),
    .wr_id        (rb_wr_id),
    .wr_bank_oh   (rb_wr_bank_oh),
    .rd_en        (rb_rd_en),
    .rd_row       (rb_rd_row),
    .rd_vc        (rb_rd_vc),
    .ram_nz       (u_list.rb_ram_nz_q),
    .head         (u_list.rb_head_q),
    .head_next    (u_list.rb_head_next),
    .head_next_new(u_list.rb_head_next_new_q),
    .last         (u_list.rb_last_q),
    .ram_rows     (u_list.rb_ram_rows_q),
    .ram_rows_inc (u_list.rb_ram_rows_inc_q),
    .ram_rows_dec (u_list.rb_ram_rows_dec_q),
    .free_count   (rb_free_count),
    .occ          (rb_occ)
);

// Row-write queue stage checker

module tbl_rxbuf_wq_chk (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic [7:0] sel[16],
    input logic [8*1024-1:0] stage_row,
    input logic [7:0] stage_sel[16],
    input logic [2:0] vc[16],
    input logic [3:0] rd,
    input logic [3:0] wr,
    input logic [4:0] count,
    input logic [4:0] count_dec,
    input logic [1:0] held,
    input logic held_in,
    input logic commit,
    input logic abort,
    input logic [1023:0] head_row,
    input logic [1023:0] held_row
);

  // Keep each entry's row as it was pushed. The gather registers the pushed rows, so a row
  // arrives a cycle after the select that places it, and the selects are copied here to
  // meet it.
  logic [7:0] sel_q[16];
  logic [1023:0] expect_q[16];
  logic [1023:0] expect_row[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 16; e++) sel_q[e] <= 8'd0;
    end else begin
      for (int e = 0; e < 16; e++) sel_q[e] <= lc_flush ? 8'd0 : sel[e];
    end
  end

  always_ff @(posedge clk) expect_q <= expect_row;

  always_comb begin
    for (int e = 0; e < 16; e++) begin
      expect_row[e] = expect_q[e];
      for (int v = 0; v < 8; v++) begin
        if (sel_q[e][v]) expect_row[e] = stage_row[1024*v+:1024];
      end
    end
  end

  for (genvar e = 0; e < 16; e++) begin : g_entry
    a_stage_one_row :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sel[e]));
    a_stage_in_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_sel[e] != 8'd0 |-> 5'(4'(e[3:0] - rd)) < count);
    a_stage_vc :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_sel[e] != 8'd0 |-> stage_sel[e][vc[e]]);
  end

  // Check the count kept one below, from which the next count is added
  a_count_dec :
  assert property (@(posedge clk) disable iff (!rst_n) count_dec == count - 5'd1);

  // An open message holds at most three rows
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(held == 2'd3 && held_in && !commit && !abort));

  a_head_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      count != 5'd0 && !lc_flush |-> head_row == expect_row[rd]);
  a_held_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      held != 2'd0 && !lc_flush |-> held_row == expect_row[4'(wr - 4'(held))]);

endmodule

bind tbl_rxbuf_wq tbl_rxbuf_wq_chk u_wq_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .lc_flush (lc_flush),
    .sel      (wq_sel),
    .stage_row(wq_stage_row),
    .stage_sel(wq_stage_sel_q),
    .vc       (wq_vc_q),
    .rd       (wq_rd_q),
    .wr       (wq_wr_q),
    .count    (wq_cnt_q),
    .count_dec(wq_cnt_dec_q),
    .held     (wq_held_q),
    .held_in  (wq_held_in),
    .commit   (wq_commit),
    .abort    (wq_abort),
    .head_row (wq_head_row),
    .held_row (wq_held_row)
);

// Free list checker

module tbl_rxbuf_free_chk #(
    parameter int AW = 8
) (
    input logic clk,
    input logic rst_n,
    input logic nz,
    input logic [AW:0] count
);

  // The non-empty flag follows the FIFO count
  a_nz_count :
  assert property (@(posedge clk) disable iff (!rst_n) nz == (count != '0));

endmodule

bind tbl_rxbuf_free tbl_rxbuf_free_chk #(
    .AW(AW)
) u_free_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .nz   (fl_nz_q),
    .count(fl_cnt_q)
);
