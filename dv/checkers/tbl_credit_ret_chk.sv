// Credit return checker

module tbl_credit_ret_chk #(
    parameter int NCONS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [NCONS-1:0] cn_free_valid,
    input wire [NCONS*3-1:0] cn_free_vc,
    input wire [NCONS-1:0] cn_free_pool,
    input wire [NCONS*5-1:0] cn_free_cnt,
    input wire cm_draw_valid,
    input wire [2:0] cm_draw_type,
    input wire [25:0] cr_slot0_cu,
    input wire cr_credit_due,
    input wire [127:0] cr_credit_payload,
    input wire [12:0] cr_freed_q[0:15],
    input wire [12:0] cr_pending_q[0:15],
    input wire [7:0] cr_free_s1[0:15],
    input wire [15:0] cr_first_q,
    input wire [15:0] cr_second_q
);

  wire [3:0] index_0 = {cr_slot0_cu[3:1], cr_slot0_cu[4]};
  wire [3:0] index_1 = {cr_slot0_cu[16:14], cr_slot0_cu[17]};
  wire [7:0] count_0 = cr_slot0_cu[12:5];
  wire [7:0] count_1 = cr_slot0_cu[25:18];
  wire slot0_draw = cm_draw_valid && (cm_draw_type == 3'd0 || cm_draw_type == 3'd1);

  // Draws are at least two cycles apart
  a_draw_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cm_draw_valid |=> !cm_draw_valid);

  // Slot-0 fields: distinct indices, counts within the pending counts
  a_fields_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_slot0_cu[0] && cr_slot0_cu[13] |-> index_0 != index_1);
  a_field_0_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot0_draw && cr_slot0_cu[0] |-> count_0 != 8'd0 && 13'(count_0) <= cr_pending_q[index_0]);
  a_field_1_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot0_draw && cr_slot0_cu[13] |-> count_1 != 8'd0 && 13'(count_1) <= cr_pending_q[index_1]);

  // Picks are one-hot and never the same index
  a_first_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cr_first_q));
  a_second_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cr_second_q));
  a_picks_differ :
  assert property (@(posedge clk) disable iff (!rst_n) (cr_first_q & cr_second_q) == 16'd0);

  // Payload lanes within the pending counts, and a credit flit has content
  generate
    for (genvar i = 0; i < 16; i++) begin : g_idx
      a_payload_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          cm_draw_valid && cm_draw_type == 3'd2 |->
          13'(cr_credit_payload[8*i+:8]) <= cr_pending_q[i]);
      a_pending_bound :
      assert property (@(posedge clk) disable iff (!rst_n) cr_pending_q[i] <= 13'd7552);
    end
  endgenerate
  a_credit_content :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_draw_valid && cm_draw_type == 3'd2 |-> cr_credit_payload != 128'd0);

  // Count frees and reported slots per pair since the last flush. A sync
  // reports every pending slot.
  logic [12:0] free_sum[16];
  logic [12:0] report_sum[16];
  logic [12:0] freed[16];
  logic [12:0] reported[16];
  always_comb begin
    for (int i = 0; i < 16; i++) begin
      free_sum[i]   = 13'd0;
      report_sum[i] = 13'd0;
      if (cm_draw_valid && cm_draw_type == 3'd2) report_sum[i] = 13'(cr_credit_payload[8*i+:8]);
      if (cm_draw_valid && cm_draw_type == 3'd3) report_sum[i] = cr_pending_q[i];
    end
    for (int k = 0; k < NCONS; k++) begin
      if (cn_free_valid[k]) begin
        free_sum[{cn_free_vc[3*k+:3], cn_free_pool[k]}] += 13'(cn_free_cnt[5*k+:5]);
      end
    end
    if (slot0_draw && cr_slot0_cu[0]) report_sum[index_0] = 13'(count_0);
    if (slot0_draw && cr_slot0_cu[13]) report_sum[index_1] = 13'(count_1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) begin
        freed[i] <= 13'd0;
        reported[i] <= 13'd0;
      end
    end else begin
      for (int i = 0; i < 16; i++) begin
        freed[i] <= lc_flush ? 13'd0 : freed[i] + free_sum[i];
        reported[i] <= lc_flush ? 13'd0 : reported[i] + report_sum[i];
      end
    end
  end

  // Every freed slot is counted once, and is either reported or pending
  generate
    for (genvar i = 0; i < 16; i++) begin : g_count
      a_frees_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          cr_freed_q[i] + 13'(cr_free_s1[i]) == freed[i]);
      a_reports_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          reported[i] + cr_pending_q[i] + 13'(cr_free_s1[i]) == freed[i]);
    end
  endgenerate

  // Flush clears every report
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_flush |=> cr_slot0_cu == 26'd0 && !cr_credit_due && cr_credit_payload == 128'd0);

endmodule

bind tbl_credit_ret tbl_credit_ret_chk #(
    .NCONS(NCONS)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lc_flush         (lc_flush),
    .cn_free_valid    (cn_free_valid),
    .cn_free_vc       (cn_free_vc),
    .cn_free_pool     (cn_free_pool),
    .cn_free_cnt      (cn_free_cnt),
    .cm_draw_valid    (cm_draw_valid),
    .cm_draw_type     (cm_draw_type),
    .cr_slot0_cu      (cr_slot0_cu),
    .cr_credit_due    (cr_credit_due),
    .cr_credit_payload(cr_credit_payload),
    .cr_freed_q       (cr_freed_q),
    .cr_pending_q     (cr_pending_q),
    .cr_free_s1       (cr_free_s1),
    .cr_first_q       (cr_first_q),
    .cr_second_q      (cr_second_q)
);
