// Credit tracker checker

module tbl_credit_trk_chk (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire rc_valid,
    input wire rc_sync_valid,
    input wire [1:0] pk_debit_valid,
    input wire [5:0] pk_debit_vc,
    input wire [1:0] pk_debit_pool,
    input wire [9:0] pk_debit_cnt,
    input wire [103:0] trk_res_avail,
    input wire [12:0] trk_sh_avail,
    input wire [12:0] tk_returned_q[0:15],
    input wire [12:0] tk_outstanding_q[0:15],
    input wire [12:0] tk_res_size_q[0:7],
    input wire [12:0] tk_sh_size_q,
    input wire [15:0] tk_sh_total_q,
    input wire [12:0] tk_sh_ret_s2[0:7],
    input wire [15:0] tk_sh_ret_sum_s3
);

  // Sum the shared pool from the per-VC counts and the return pipeline
  logic [15:0] shared_sum;
  logic [15:0] shared_in_flight;
  always_comb begin
    shared_sum = 16'd0;
    shared_in_flight = tk_sh_ret_sum_s3;
    for (int v = 0; v < 8; v++) begin
      shared_sum = shared_sum + 16'(tk_outstanding_q[2*v+1]);
      shared_in_flight = shared_in_flight + 16'(tk_sh_ret_s2[v]);
    end
  end

  // Inputs
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(rc_valid && rc_sync_valid));
  a_debit_size_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_debit_valid[0] |-> pk_debit_cnt[4:0] != 5'd0 && pk_debit_cnt[4:0] <= 5'd19);
  a_debit_size_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_debit_valid[1] |-> pk_debit_cnt[9:5] != 5'd0 && pk_debit_cnt[9:5] <= 5'd19);

  // Sender view within the advertised pools
  generate
    for (genvar v = 0; v < 8; v++) begin : g_vc
      a_reserved_view :
      assert property (@(posedge clk) disable iff (!rst_n)
          tk_outstanding_q[2*v] <= tk_res_size_q[v]);
      a_shared_view :
      assert property (@(posedge clk) disable iff (!rst_n) tk_outstanding_q[2*v+1] <= tk_sh_size_q);
      a_reserved_out :
      assert property (@(posedge clk) disable iff (!rst_n)
          trk_res_avail[13*v+:13] <= tk_res_size_q[v]);
    end
  endgenerate

  // Running shared count
  a_shared_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      tk_sh_total_q == shared_sum + shared_in_flight);
  a_shared_pool :
  assert property (@(posedge clk) disable iff (!rst_n) tk_sh_total_q <= 16'(tk_sh_size_q));
  a_shared_out :
  assert property (@(posedge clk) disable iff (!rst_n) trk_sh_avail <= tk_sh_size_q);

  // Count debits per pair since the last flush
  logic [12:0] debit_sum[16];
  logic [12:0] debited  [16];
  always_comb begin
    for (int i = 0; i < 16; i++) debit_sum[i] = 13'd0;
    for (int k = 0; k < 2; k++) begin
      if (pk_debit_valid[k]) begin
        debit_sum[{pk_debit_vc[3*k+:3], pk_debit_pool[k]}] += 13'(pk_debit_cnt[5*k+:5]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) debited[i] <= 13'd0;
    end else begin
      for (int i = 0; i < 16; i++) debited[i] <= lc_flush ? 13'd0 : debited[i] + debit_sum[i];
    end
  end

  // Every debit is either returned or still outstanding
  generate
    for (genvar i = 0; i < 16; i++) begin : g_pair
      a_debits_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          tk_returned_q[i] + tk_outstanding_q[i] == debited[i]);
    end
  endgenerate

  // The offered credits and the outstanding count fit in each pool
  generate
    for (genvar v = 0; v < 8; v++) begin : g_offer
      a_reserved_offer :
      assert property (@(posedge clk) disable iff (!rst_n)
          14'(trk_res_avail[13*v+:13]) + 14'(tk_outstanding_q[2*v]) <= 14'(tk_res_size_q[v]));
    end
  endgenerate
  a_shared_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      17'(trk_sh_avail) + 17'(tk_sh_total_q) <= 17'(tk_sh_size_q));

  // Flush clears the view
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_flush |=> tk_sh_total_q == 16'd0 && trk_sh_avail == 13'd0 && trk_res_avail == 104'd0);

endmodule

bind tbl_credit_trk tbl_credit_trk_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lc_flush        (lc_flush),
    .rc_valid        (rc_valid),
    .rc_sync_valid   (rc_sync_valid),
    .pk_debit_valid  (pk_debit_valid),
    .pk_debit_vc     (pk_debit_vc),
    .pk_debit_pool   (pk_debit_pool),
    .pk_debit_cnt    (pk_debit_cnt),
    .trk_res_avail   (trk_res_avail),
    .trk_sh_avail    (trk_sh_avail),
    .tk_returned_q   (tk_returned_q),
    .tk_outstanding_q(tk_outstanding_q),
    .tk_res_size_q   (tk_res_size_q),
    .tk_sh_size_q    (tk_sh_size_q),
    .tk_sh_total_q   (tk_sh_total_q),
    .tk_sh_ret_s2    (tk_sh_ret_s2),
    .tk_sh_ret_sum_s3(tk_sh_ret_sum_s3)
);
