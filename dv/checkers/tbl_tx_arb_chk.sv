// Transmit arbiter checker

module tbl_tx_arb_chk #(
    parameter int NSRC  = 20,
    parameter int SRC_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic lc_up,
    input logic lc_flush,
    input logic grant_room,
    input logic lead_short,
    input logic [NSRC-1:0] ok1,
    input logic [NSRC-1:0] ok2,
    input logic [NSRC-1:0] vpos,
    input logic repl_vc_d,
    input logic later2,
    input logic [NSRC-1:0] desc_head_valid,
    input logic [NSRC-1:0] desc_next_valid,
    input logic [NSRC-1:0] desc_pop,
    input logic [NSRC-1:0] pick1,
    input logic [NSRC-1:0] pick2,
    input logic grant1,
    input logic grant2,
    input logic [1:0] gnt_valid_q,
    input logic [2*SRC_W-1:0] gnt_src_q,
    input logic [5:0] gnt_vc_q,
    input logic [1:0] gnt_pool_q,
    input logic signed [13:0] port_def_q[NSRC],
    input logic signed [13:0] vc_def_q[8]
);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (desc_pop & ~desc_head_valid) == '0)
  else $error("grant to a source with no complete message");

  // Queues pop one cycle after the grant
  logic [NSRC-1:0] granted;
  assign granted = (grant1 ? pick1 : '0) | (grant2 ? pick2 : '0);

  a_pop_enable :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop != '0 |-> $past(
      lc_up && grant_room && !lc_flush
  ))
  else $error("grant while the link is down, the aligner is full or a flush is on");

  a_pop_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 desc_pop == $past(granted))
  else $error("queue pop does not follow the grant by one cycle");

  // A grant behind a pop still in flight takes the second message
  a_grant_visible :
  assert property (@(posedge clk) disable iff (!rst_n)
      (granted & ~desc_pop & ~desc_head_valid) == '0 &&
      (granted & desc_pop & ~desc_next_valid) == '0)
  else $error("grant to a message that is not yet complete in its queue");

  a_pop_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(desc_pop) <= 2)
  else $error("more than two grants in one cycle");

  a_gnt_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_valid_q == 2'b11 |-> gnt_src_q[0+:SRC_W] != gnt_src_q[SRC_W+:SRC_W])
  else $error("two grants to one source in one cycle");

  a_gnt_order :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid_q[1] |-> gnt_valid_q[0])
  else $error("second grant without a first");

  // Deficits stay between the overdraft bound and one quantum of the largest weight
  logic def_ok;
  always_comb begin
    def_ok = 1'b1;
    for (int s = 0; s < NSRC; s++) begin
      if (port_def_q[s] < -14'sd4096 || port_def_q[s] > 14'sd4080) def_ok = 1'b0;
    end
    for (int v = 0; v < 8; v++) begin
      if (vc_def_q[v] < -14'sd4096 || vc_def_q[v] > 14'sd4080) def_ok = 1'b0;
    end
  end

  a_deficit_range :
  assert property (@(posedge clk) disable iff (!rst_n) def_ok)
  else $error("deficit out of range");

  // Fill the flit from a later tier only while the lead is short, and then
  // whenever another source can take a second grant
  a_later_short :
  assert property (@(posedge clk) disable iff (!rst_n) grant2 && later2 |-> lead_short)
  else $error("second grant from a later tier while the lead was not short");

  a_fill_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant1 && lead_short && (ok2 & ~pick1) != '0 |-> grant2)
  else $error("second grant left unused while the lead was short");

  // Never refill the class levels past a source that is positive and can be granted
  a_refill_positive :
  assert property (@(posedge clk) disable iff (!rst_n) repl_vc_d |-> (ok1 & vpos) == '0)
  else $error("class levels refilled while a positive source could be granted");

  // Count cycles of two grants, and of two on one pool
  longint unsigned cover_later = 0;
  longint unsigned cover_two_grants = 0;
  longint unsigned cover_two_one_pool = 0;
  wire same_pool = gnt_pool_q[0] == gnt_pool_q[1] &&
      (gnt_pool_q[0] || gnt_vc_q[2:0] == gnt_vc_q[5:3]);

  always @(posedge clk) begin
    if (rst_n && grant2 && later2) cover_later <= cover_later + 1;
    if (rst_n && gnt_valid_q == 2'b11) begin
      cover_two_grants <= cover_two_grants + 1;
      if (same_pool) cover_two_one_pool <= cover_two_one_pool + 1;
    end
  end

  final
    $display(
        "COVER %m: %0d cycles with two grants, %0d with two grants on one pool, %0d second grants from a later tier",
        cover_two_grants,
        cover_two_one_pool,
        cover_later
    );

endmodule

bind tbl_tx_arb tbl_tx_arb_chk #(
    .NSRC (NSRC),
    .SRC_W(SRC_W)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lc_up          (lc_up),
    .lc_flush       (lc_flush),
    .grant_room     (grant_room),
    .lead_short     (lead_short),
    .ok1            (ok1),
    .ok2            (ok2),
    .vpos           (vpos),
    .repl_vc_d      (repl_vc_d),
    .later2         (later2),
    .desc_head_valid(desc_head_valid),
    .desc_next_valid(desc_next_valid),
    .desc_pop       (desc_pop),
    .pick1          (pick1),
    .pick2          (pick2),
    .grant1         (grant1),
    .grant2         (grant2),
    .gnt_valid_q    (gnt_valid_q),
    .gnt_src_q      (gnt_src_q),
    .gnt_vc_q       (gnt_vc_q),
    .gnt_pool_q     (gnt_pool_q),
    .port_def_q     (port_def_q),
    .vc_def_q       (vc_def_q)
);
