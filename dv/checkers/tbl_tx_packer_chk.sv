// Flit packer checker

module tbl_tx_packer_chk #(
    parameter int NSRC = 20
) (
    input logic clk,
    input logic rst_n,
    input logic lc_up,
    input logic lc_flush,
    input logic [NSRC-1:0] src_ready,
    input logic [103:0] cfg_vc_cap,
    input logic [103:0] trk_res_avail,
    input logic [103:0] trk_sh_used,
    input logic [12:0] trk_sh_avail,
    input logic [1:0] pk_debit_valid,
    input logic [5:0] pk_debit_vc,
    input logic [1:0] pk_debit_pool,
    input logic [9:0] pk_debit_cnt,
    input logic pk_flit_valid,
    input logic pk_flit_ready,
    input logic [2047:0] pk_flit_data,
    input logic [29:0] pk_flit_kinds
);

  // Sum this cycle's debits per pool and per cap
  logic [5:0] res_debit[8];
  logic [5:0] cap_debit[8];
  logic [5:0] sh_debit;
  always_comb begin
    sh_debit = '0;
    for (int v = 0; v < 8; v++) begin
      res_debit[v] = '0;
      cap_debit[v] = '0;
    end
    for (int i = 0; i < 2; i++) begin
      if (pk_debit_valid[i]) begin
        if (pk_debit_pool[i]) begin
          sh_debit = sh_debit + 6'(pk_debit_cnt[5*i+:5]);
          cap_debit[pk_debit_vc[3*i+:3]] = cap_debit[pk_debit_vc[3*i+:3]] +
              6'(pk_debit_cnt[5*i+:5]);
        end else begin
          res_debit[pk_debit_vc[3*i+:3]] = res_debit[pk_debit_vc[3*i+:3]] +
              6'(pk_debit_cnt[5*i+:5]);
        end
      end
    end
  end

  // A cap change takes two cycles to reach the grants
  logic [103:0] cap_q1, cap_q2;
  always_ff @(posedge clk) begin
    cap_q1 <= cfg_vc_cap;
    cap_q2 <= cap_q1;
  end

  logic res_ok, sh_ok, cap_ok;
  always_comb begin
    res_ok = 1'b1;
    cap_ok = 1'b1;
    for (int v = 0; v < 8; v++) begin
      logic [13:0] cap_max;
      cap_max = 14'(cfg_vc_cap[13*v+:13]);
      if (14'(cap_q1[13*v+:13]) > cap_max) cap_max = 14'(cap_q1[13*v+:13]);
      if (14'(cap_q2[13*v+:13]) > cap_max) cap_max = 14'(cap_q2[13*v+:13]);
      if (14'(res_debit[v]) > 14'(trk_res_avail[13*v+:13])) res_ok = 1'b0;
      if (14'(trk_sh_used[13*v+:13]) + 14'(cap_debit[v]) > cap_max) cap_ok = 1'b0;
    end
    sh_ok = 14'(sh_debit) <= 14'(trk_sh_avail);
  end

  // Credit invariant
  a_res_pool :
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) res_ok)
  else $error("reserved pool overdrawn");

  a_shared_pool :
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) sh_ok)
  else $error("shared pool overdrawn");

  a_vc_cap :
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) cap_ok)
  else $error("VC cap exceeded");

  a_debit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!pk_debit_valid[0] || (pk_debit_cnt[4:0] != 5'd0 && pk_debit_cnt[4:0] <= 5'd19)) &&
      (!pk_debit_valid[1] || (pk_debit_cnt[9:5] != 5'd0 && pk_debit_cnt[9:5] <= 5'd19)))
  else $error("debit count out of range");

  a_debit_order :
  assert property (@(posedge clk) disable iff (!rst_n) pk_debit_valid[1] |-> pk_debit_valid[0])
  else $error("second debit without a first");

  a_debit_up :
  assert property (@(posedge clk) disable iff (!rst_n) pk_debit_valid != 2'b00 |-> $past(lc_up))
  else $error("debit while the link was down");

  // Flit handshake
  a_flit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_flit_valid && !pk_flit_ready && !lc_flush |=>
      pk_flit_valid && $stable(
      pk_flit_data
  ) && $stable(
      pk_flit_kinds
  ))
  else $error("flit dropped or changed before it was taken");

  a_flit_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_flit_valid |-> pk_flit_data[127:0] == 128'd0)
  else $error("slot 0 of a packed flit is not zero");

  a_flit_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pk_flit_valid |-> pk_flit_kinds[1:0] != 2'd0)
  else $error("flit sent with an empty first slot");

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) lc_flush |=> !pk_flit_valid)
  else $error("flit valid after a flush");

  // Nothing accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> src_ready == '0 && !pk_flit_valid && pk_debit_valid == 2'b00)
  else $error("ready or valid set in reset");

endmodule

bind tbl_tx_packer tbl_tx_packer_chk #(
    .NSRC(NSRC)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lc_up         (lc_up),
    .lc_flush      (lc_flush),
    .src_ready     (src_ready),
    .cfg_vc_cap    (cfg_vc_cap),
    .trk_res_avail (trk_res_avail),
    .trk_sh_used   (trk_sh_used),
    .trk_sh_avail  (trk_sh_avail),
    .pk_debit_valid(pk_debit_valid),
    .pk_debit_vc   (pk_debit_vc),
    .pk_debit_pool (pk_debit_pool),
    .pk_debit_cnt  (pk_debit_cnt),
    .pk_flit_valid (pk_flit_valid),
    .pk_flit_ready (pk_flit_ready),
    .pk_flit_data  (pk_flit_data),
    .pk_flit_kinds (pk_flit_kinds)
);
