// Pool occupancy checker

module tbl_rxbuf_occ_chk #(
    parameter int NCONS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire up_valid,
    input wire [7:0] up_slot_valid,
    input wire [23:0] up_slot_vc,
    input wire [7:0] up_slot_pool,
    input wire [NCONS-1:0] cn_free_valid,
    input wire [NCONS*3-1:0] cn_free_vc,
    input wire [NCONS-1:0] cn_free_pool,
    input wire [NCONS*5-1:0] cn_free_cnt,
    input wire [12:0] oc_occ_q[0:15],
    input wire [3:0] oc_in_q[0:15],
    input wire [7:0] oc_out_q[0:15],
    input wire [3:0] oc_in[0:15],
    input wire [7:0] oc_out[0:15],
    input wire [13:0] oc_sh_q,
    input wire [3:0] oc_in_sh_q,
    input wire [7:0] oc_out_sh_q,
    input wire [3:0] oc_in_sh,
    input wire [7:0] oc_out_sh
);

  // Count the slots each pair holds from the unit's inputs
  logic [12:0] held[16];
  logic [13:0] held_shared;
  logic [12:0] step[16];
  logic [13:0] step_shared;

  always_comb begin
    step_shared = 14'd0;
    for (int i = 0; i < 16; i++) step[i] = 13'd0;
    for (int k = 0; k < 8; k++) begin
      if (up_valid && up_slot_valid[k]) begin
        step[{up_slot_vc[3*k+:3], up_slot_pool[k]}] += 13'd1;
        if (up_slot_pool[k]) step_shared += 14'd1;
      end
    end
    for (int g = 0; g < NCONS; g++) begin
      if (cn_free_valid[g]) begin
        step[{cn_free_vc[3*g+:3], cn_free_pool[g]}] -= 13'(cn_free_cnt[5*g+:5]);
        if (cn_free_pool[g]) step_shared -= 14'(cn_free_cnt[5*g+:5]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) held[i] <= 13'd0;
      held_shared <= 14'd0;
    end else begin
      for (int i = 0; i < 16; i++) held[i] <= lc_flush ? 13'd0 : held[i] + step[i];
      held_shared <= lc_flush ? 14'd0 : held_shared + step_shared;
    end
  end

  // The counts plus the slots still in the input stages are the slots held
  generate
    for (genvar i = 0; i < 16; i++) begin : g_pair
      a_occ_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          oc_occ_q[i] + 13'(oc_in_q[i]) + 13'(oc_in[i]) ==
          held[i] + 13'(oc_out_q[i]) + 13'(oc_out[i]));
    end
  endgenerate

  a_shared_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      oc_sh_q + 14'(oc_in_sh_q) + 14'(oc_in_sh) ==
      held_shared + 14'(oc_out_sh_q) + 14'(oc_out_sh));

endmodule

bind tbl_rxbuf_occ tbl_rxbuf_occ_chk #(
    .NCONS(NCONS)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lc_flush     (lc_flush),
    .up_valid     (up_valid),
    .up_slot_valid(up_slot_valid),
    .up_slot_vc   (up_slot_vc),
    .up_slot_pool (up_slot_pool),
    .cn_free_valid(cn_free_valid),
    .cn_free_vc   (cn_free_vc),
    .cn_free_pool (cn_free_pool),
    .cn_free_cnt  (cn_free_cnt),
    .oc_occ_q     (oc_occ_q),
    .oc_in_q      (oc_in_q),
    .oc_out_q     (oc_out_q),
    .oc_in        (oc_in),
    .oc_out       (oc_out),
    .oc_sh_q      (oc_sh_q),
    .oc_in_sh_q   (oc_in_sh_q),
    .oc_out_sh_q  (oc_out_sh_q),
    .oc_in_sh     (oc_in_sh),
    .oc_out_sh    (oc_out_sh)
);
