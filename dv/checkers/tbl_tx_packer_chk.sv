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
      // Judge only a VC debited now, since a cap lowered below what the VC
      // holds is legal and only stops its next grants
      if (cap_debit[v] != 6'd0 && 14'(trk_sh_used[13*v+:13]) + 14'(cap_debit[v]) > cap_max)
        cap_ok = 1'b0;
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

  // Count the kinds of the slots sent, and flits with three whole 64-byte writes
  longint unsigned cover_kind[4] = '{0, 0, 0, 0};
  longint unsigned cover_three_writes = 0;
  longint unsigned cover_at_cap = 0;
  longint unsigned cover_shared_empty = 0;
  wire flit_taken = pk_flit_valid && pk_flit_ready && !lc_flush;

  always @(posedge clk) begin
    if (rst_n && flit_taken) begin
      int writes;
      logic [127:0] header;
      writes = 0;
      for (int s = 1; s < 16; s++) begin
        cover_kind[pk_flit_kinds[2*(s-1)+:2]] += 1;
        header = pk_flit_data[128*s+:128];
        if (s + 4 < 16 && pk_flit_kinds[2*(s-1)+:2] == 2'd1 && header[1:0] == 2'd1 &&
            header[10:6] == 5'd4 && !header[11] && pk_flit_kinds[2*s+:8] == 8'b10_10_10_10)
          writes++;
      end
      if (writes == 3) cover_three_writes += 1;
    end
  end

  // Count each time a VC reaches its cap, and the shared pool runs out of credit
  logic [7:0] at_cap, at_cap_q;
  logic shared_empty, shared_empty_q;
  always_comb begin
    at_cap = '0;
    shared_empty = 1'b0;
    for (int v = 0; v < 8; v++) begin
      if (trk_sh_used[13*v+:13] != 13'd0 && trk_sh_used[13*v+:13] >= cfg_vc_cap[13*v+:13])
        at_cap[v] = lc_up;
      if (trk_sh_used[13*v+:13] != 13'd0 && trk_sh_avail == 13'd0) shared_empty = lc_up;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      at_cap_q <= '0;
      shared_empty_q <= 1'b0;
    end else begin
      at_cap_q <= at_cap;
      shared_empty_q <= shared_empty;
      cover_at_cap <= cover_at_cap + 64'($countones(at_cap & ~at_cap_q));
      if (shared_empty && !shared_empty_q) cover_shared_empty <= cover_shared_empty + 1;
    end
  end

  function automatic longint unsigned least_kind();
    longint unsigned least = cover_kind[0];
    for (int k = 1; k < 4; k++) if (cover_kind[k] < least) least = cover_kind[k];
    return least;
  endfunction

  final
    $display(
        "COVER %m: every slot kind at least %0d times (%0d header, %0d data, %0d strobe, %0d empty), %0d flits with three 64-byte writes, %0d VCs reaching their cap, %0d times the shared pool empty",
        least_kind(),
        cover_kind[1],
        cover_kind[2],
        cover_kind[3],
        cover_kind[0],
        cover_three_writes,
        cover_at_cap,
        cover_shared_empty
    );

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
