// Receive buffer VC lists

module tbl_rxbuf_list #(
    parameter integer NCONS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [NCONS-1:0] cn_req_valid,
    input wire [NCONS*3-1:0] cn_req_vc,
    output wire [NCONS-1:0] cn_req_ready,
    output wire [7:0] rb_vc_avail,
    input wire [8*3-1:0] ls_vis_cnt,
    input wire [8*3-1:0] ls_tail_cnt_next,
    input wire ls_om_open_next,
    input wire [2:0] ls_om_vc_next,
    input wire [2:0] ls_om_start_next,
    input wire ls_commit,
    input wire ls_abort,
    input wire [2:0] ls_om_vc,
    input wire [1:0] ls_held_count,
    input wire [7:0] ls_push_taken,
    input wire [7:0] ls_push_held,
    input wire [2:0] ls_wq_vc,
    input wire [NCONS-1:0] ls_grant,
    input wire ls_wr_en,
    input wire [9:0] ls_wr_id,
    output wire [NCONS-1:0] ls_accept,
    output wire [NCONS-1:0] ls_want_ram,
    output wire [NCONS-1:0] ls_want_tail,
    output wire [NCONS*3-1:0] ls_req_vc,
    output wire [NCONS*2-1:0] ls_req_bank,
    output wire [NCONS*8-1:0] ls_req_row,
    output wire [3:0] ls_bank_wanted,
    output wire [NCONS*3-1:0] ls_req_first,
    output wire [NCONS*3-1:0] ls_req_tail_cnt
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NV = TBL_NUM_VC;
  localparam integer NB = TBL_RB_BANKS;
  localparam integer AW = TBL_RB_ROW_W;
  localparam integer BANK_AW = AW - 2;
  localparam integer CNT_W = AW + 1;
  localparam integer VPG = NV / NCONS;
  localparam integer VC_LOCAL_I = VPG - 1;
  localparam [2:0] VC_LOCAL = VC_LOCAL_I[2:0];

  integer v;
  integer g;

  // Hold per-VC list state
  reg [AW-1:0] rb_head_q[0:NV-1];
  reg [AW-1:0] rb_head_next_q[0:NV-1];
  reg [AW-1:0] rb_last_q[0:NV-1];
  reg [CNT_W-1:0] rb_ram_rows_q[0:NV-1];
  reg [3:0] rb_wq_rows_q[0:NV-1];
  reg [2:0] rb_rd_off_q[0:NV-1];
  reg [NV-1:0] rb_ram_nz_q;
  reg [NV-1:0] rb_ram_many_q;
  reg [NV-1:0] rb_ram_three_q;
  reg [NV-1:0] rb_avail_q;

  // Group g reads only its own VCs (g * VPG onwards), so the VC number is
  // rebuilt from the group and the low bits of the request. In the switch
  // build this makes every per-group lookup a constant.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NCONS*3-1:0] rb_req_vc_in = cn_req_vc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NCONS*3-1:0] rb_group_base;

  genvar gq;
  generate
    for (gq = 0; gq < NCONS; gq = gq + 1) begin : g_group
      localparam integer BASE = gq * VPG;
      assign rb_group_base[3*gq+:3] = BASE[2:0];
    end
  endgenerate

  // Count the tail slots a consumer may read now, and after this beat from
  // the open message that the beat leaves
  wire rb_held_in = |(ls_push_taken & ls_push_held);
  wire rb_held_none_next = !rb_held_in && (ls_commit || ls_abort || ls_held_count == 2'd0);
  reg [2:0] rb_vis_cnt[0:NV-1];
  reg [2:0] rb_vis_next[0:NV-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      rb_vis_cnt[v] = ls_vis_cnt[3*v+:3];
      if (ls_om_open_next && ls_om_vc_next == v[2:0])
        rb_vis_next[v] = rb_held_none_next ? ls_om_start_next : 3'd0;
      else rb_vis_next[v] = ls_tail_cnt_next[3*v+:3];
    end
  end

  // Classify each request. A flush does not gate requests, which keeps it
  // off the ready path. Every register it clears takes the flush over the
  // update of the same cycle.
  reg [2:0] rb_req_vc[0:NCONS-1];
  reg [NCONS-1:0] rb_want_ram;
  reg [NCONS-1:0] rb_want_tail;
  reg [1:0] rb_req_bank[0:NCONS-1];
  reg [NCONS*3-1:0] rb_req_vc_flat;
  reg [NCONS*2-1:0] rb_req_bank_flat;
  reg [NCONS*BANK_AW-1:0] rb_req_row_flat;
  reg [NB-1:0] rb_bank_wanted;

  // Decode each VC's head bank ahead from registers
  reg [NB-1:0] rb_vc_banks[0:NV-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      rb_vc_banks[v] = {NB{1'b0}};
      if (rb_ram_nz_q[v]) rb_vc_banks[v][rb_head_q[v][AW-1:BANK_AW]] = 1'b1;
    end
  end

  always @* begin
    rb_bank_wanted = {NB{1'b0}};
    for (g = 0; g < NCONS; g = g + 1) begin
      rb_req_vc[g] = rb_group_base[3*g+:3] | (rb_req_vc_in[3*g+:3] & VC_LOCAL);
      rb_req_bank[g] = rb_head_q[rb_req_vc[g]][AW-1:BANK_AW];
      rb_req_vc_flat[3*g+:3] = rb_req_vc[g];
      rb_req_bank_flat[2*g+:2] = rb_req_bank[g];
      rb_req_row_flat[BANK_AW*g+:BANK_AW] = rb_head_q[rb_req_vc[g]][BANK_AW-1:0];
      rb_want_ram[g] = cn_req_valid[g] && rb_ram_nz_q[rb_req_vc[g]];
      rb_want_tail[g] = cn_req_valid[g] && !rb_ram_nz_q[rb_req_vc[g]] &&
          (rb_wq_rows_q[rb_req_vc[g]] == 4'd0) &&
          (rb_vis_cnt[rb_req_vc[g]] > rb_rd_off_q[rb_req_vc[g]]);
      if (cn_req_valid[g]) rb_bank_wanted = rb_bank_wanted | rb_vc_banks[rb_req_vc[g]];
    end
  end

  assign cn_req_ready = ls_grant | rb_want_tail;
  assign ls_accept = cn_req_valid & cn_req_ready;

  // Link the written row behind the last row of its VC. Each bank keeps the
  // successors of its own rows. The link is registered and written a cycle
  // later, which keeps the late row choice off the wide array write, and a
  // lookup of the link in that cycle takes it from the register.
  reg rb_link_we_s1;
  reg [AW-1:0] rb_link_at_s1;
  reg [AW-1:0] rb_link_id_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rb_link_we_s1 <= 1'b0;
    else rb_link_we_s1 <= ls_wr_en && rb_ram_nz_q[ls_wq_vc];
  end

  always @(posedge clk) begin
    rb_link_at_s1 <= rb_last_q[ls_wq_vc];
    rb_link_id_s1 <= ls_wr_id;
  end

  // Take a next row that is the row written in the cycle before from the link register. The
  // next-row registers then never wait for the late choice of the written row.
  reg [NV-1:0] rb_head_next_new_q;
  reg [AW-1:0] rb_head_next[0:NV-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1)
    rb_head_next[v] = rb_head_next_new_q[v] ? rb_link_id_s1 : rb_head_next_q[v];
  end

  // Look up the row after the next row of the VC each group asks for. A read moves the head
  // to the registered next row, and this lookup becomes the new next row, so neither waits
  // for the bank grants.
  reg [AW-1:0] rb_grp_next[0:NCONS-1];
  wire [NB*NCONS*AW-1:0] rb_link_rd;
  reg [AW-1:0] rb_grp_next_next[0:NCONS-1];

  always @* begin
    for (g = 0; g < NCONS; g = g + 1) rb_grp_next[g] = rb_head_next[rb_req_vc[g]];
  end

  genvar gb;

  generate
    for (gb = 0; gb < NB; gb = gb + 1) begin : g_link
      reg [AW-1:0] rb_link_q[0:TBL_RB_BANK_ROWS-1];

      always @(posedge clk) begin
        if (rb_link_we_s1 && rb_link_at_s1[AW-1:BANK_AW] == gb)
          rb_link_q[rb_link_at_s1[BANK_AW-1:0]] <= rb_link_id_s1;
      end

      for (gq = 0; gq < NCONS; gq = gq + 1) begin : g_read
        assign rb_link_rd[AW*(NCONS*gb+gq)+:AW] = rb_link_q[rb_grp_next[gq][BANK_AW-1:0]];
      end
    end
  endgenerate

  always @* begin
    for (g = 0; g < NCONS; g = g + 1) begin
      if (rb_link_we_s1 && (rb_link_at_s1 == rb_grp_next[g])) rb_grp_next_next[g] = rb_link_id_s1;
      else rb_grp_next_next[g] = rb_link_rd[AW*(NCONS*rb_grp_next[g][AW-1:BANK_AW]+g)+:AW];
    end
  end

  // Keep each row count's neighbours one up and one down in registers, so the
  // late reads and writes only choose among them
  reg [CNT_W-1:0] rb_ram_rows_inc_q[0:NV-1];
  reg [CNT_W-1:0] rb_ram_rows_dec_q[0:NV-1];
  reg [3:0] rb_wq_rows_inc_q[0:NV-1];
  reg [3:0] rb_wq_rows_dec_q[0:NV-1];
  reg [NV-1:0] rb_ram_four;

  always @* begin
    for (v = 0; v < NV; v = v + 1)
    rb_ram_four[v] = (rb_ram_rows_q[v] > {{(CNT_W - 2) {1'b0}}, 2'd3});
  end

  // Compute the next list state per VC
  reg [NV-1:0] rb_cons_ram;
  reg [NV-1:0] rb_cons_tail;
  reg [AW-1:0] rb_cons_next_next[0:NV-1];
  reg [NV-1:0] rb_app;
  reg [AW-1:0] rb_head_n[0:NV-1];
  reg [AW-1:0] rb_head_next_n[0:NV-1];
  reg [NV-1:0] rb_head_next_new_n;
  reg [CNT_W-1:0] rb_ram_rows_n[0:NV-1];
  reg [3:0] rb_wq_rows_n[0:NV-1];
  reg [2:0] rb_rd_off_n[0:NV-1];
  reg [NV-1:0] rb_ram_nz_n;
  reg [NV-1:0] rb_ram_many_n;
  reg [NV-1:0] rb_ram_three_n;
  reg [NV-1:0] rb_wq_nz_n;
  reg [NV-1:0] rb_avail_n;
  reg [NV-1:0] rb_ram_up;
  reg [NV-1:0] rb_ram_down;
  reg [NV-1:0] rb_wq_up;
  reg [NV-1:0] rb_wq_down;
  reg [NV-1:0] rb_wq_counted;
  reg [NV-1:0] rb_wq_join;
  reg [3:0] rb_wq_sum[0:NV-1];
  reg [3:0] rb_wq_sum_inc[0:NV-1];
  reg [3:0] rb_wq_sum_dec[0:NV-1];
  reg [3:0] rb_wq_held_sum[0:NV-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      rb_cons_ram[v] = ls_grant[v/VPG] && (rb_req_vc[v/VPG] == v[2:0]);
      rb_cons_next_next[v] = rb_grp_next_next[v/VPG];
      rb_cons_tail[v] = 1'b0;
      for (g = 0; g < NCONS; g = g + 1) begin
        if (rb_want_tail[g] && rb_req_vc[g] == v[2:0]) rb_cons_tail[v] = 1'b1;
      end
      rb_app[v] = ls_wr_en && (ls_wq_vc == v[2:0]);

      if (rb_cons_ram[v] && rb_ram_many_q[v]) rb_head_n[v] = rb_head_next[v];
      else if (rb_app[v] && (rb_cons_ram[v] || !rb_ram_nz_q[v])) rb_head_n[v] = ls_wr_id;
      else rb_head_n[v] = rb_head_q[v];

      // The next row is defined while the VC holds two rows or more
      rb_head_next_new_n[v] = !(rb_cons_ram[v] && rb_ram_three_q[v]) && rb_app[v] &&
          (rb_cons_ram[v] ? rb_ram_many_q[v] : !rb_ram_many_q[v]);
      if (rb_cons_ram[v] && rb_ram_three_q[v]) rb_head_next_n[v] = rb_cons_next_next[v];
      else rb_head_next_n[v] = rb_head_next[v];

      // Step the row counts and their flags
      rb_ram_up[v]   = rb_app[v] && !rb_cons_ram[v];
      rb_ram_down[v] = rb_cons_ram[v] && !rb_app[v];
      if (rb_ram_up[v]) begin
        rb_ram_rows_n[v]  = rb_ram_rows_inc_q[v];
        rb_ram_many_n[v]  = rb_ram_nz_q[v];
        rb_ram_three_n[v] = rb_ram_many_q[v];
      end else if (rb_ram_down[v]) begin
        rb_ram_rows_n[v]  = rb_ram_rows_dec_q[v];
        rb_ram_many_n[v]  = rb_ram_three_q[v];
        rb_ram_three_n[v] = rb_ram_four[v];
      end else begin
        rb_ram_rows_n[v]  = rb_ram_rows_q[v];
        rb_ram_many_n[v]  = rb_ram_many_q[v];
        rb_ram_three_n[v] = rb_ram_three_q[v];
      end
      rb_ram_nz_n[v] = rb_app[v] || (rb_cons_ram[v] ? rb_ram_many_q[v] : rb_ram_nz_q[v]);

      // Held rows join the VC's queue count when their message completes
      rb_wq_counted[v] = ls_push_taken[v] && !ls_push_held[v];
      rb_wq_join[v] = ls_commit && (ls_om_vc == v[2:0]) && (ls_held_count != 2'd0);
      rb_wq_up[v] = rb_wq_counted[v] && !rb_app[v];
      rb_wq_down[v] = rb_app[v] && !rb_wq_counted[v];

      // Add the held rows from registers, and let the late row counted and row written
      // only choose among the sums and their neighbours
      rb_wq_held_sum[v] = rb_wq_rows_q[v] + {2'd0, ls_held_count};
      if (rb_wq_up[v]) begin
        rb_wq_sum[v] = rb_wq_held_sum[v] + 4'd1;
        rb_wq_sum_inc[v] = rb_wq_held_sum[v] + 4'd2;
        rb_wq_sum_dec[v] = rb_wq_held_sum[v];
      end else if (rb_wq_down[v]) begin
        rb_wq_sum[v] = rb_wq_held_sum[v] - 4'd1;
        rb_wq_sum_inc[v] = rb_wq_held_sum[v];
        rb_wq_sum_dec[v] = rb_wq_held_sum[v] - 4'd2;
      end else begin
        rb_wq_sum[v] = rb_wq_held_sum[v];
        rb_wq_sum_inc[v] = rb_wq_held_sum[v] + 4'd1;
        rb_wq_sum_dec[v] = rb_wq_held_sum[v] - 4'd1;
      end
      if (rb_wq_join[v]) begin
        rb_wq_rows_n[v] = rb_wq_sum[v];
        rb_wq_nz_n[v]   = (rb_wq_sum[v] != 4'd0);
      end else if (rb_wq_up[v]) begin
        rb_wq_rows_n[v] = rb_wq_rows_inc_q[v];
        rb_wq_nz_n[v]   = 1'b1;
      end else if (rb_wq_down[v]) begin
        rb_wq_rows_n[v] = rb_wq_rows_dec_q[v];
        rb_wq_nz_n[v]   = (rb_wq_rows_q[v] != 4'd1);
      end else begin
        rb_wq_rows_n[v] = rb_wq_rows_q[v];
        rb_wq_nz_n[v]   = (rb_wq_rows_q[v] != 4'd0);
      end

      if (rb_cons_ram[v]) rb_rd_off_n[v] = 3'd0;
      else if (rb_cons_tail[v]) rb_rd_off_n[v] = rb_vis_cnt[v];
      else rb_rd_off_n[v] = rb_rd_off_q[v];

      rb_avail_n[v] = rb_ram_nz_n[v] || rb_wq_nz_n[v] || (rb_vis_next[v] > rb_rd_off_n[v]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < NV; v = v + 1) begin
        rb_ram_rows_inc_q[v] <= {{(CNT_W - 1) {1'b0}}, 1'b1};
        rb_ram_rows_dec_q[v] <= {CNT_W{1'b1}};
        rb_wq_rows_inc_q[v]  <= 4'd1;
        rb_wq_rows_dec_q[v]  <= 4'hf;
      end
    end else if (lc_flush) begin
      for (v = 0; v < NV; v = v + 1) begin
        rb_ram_rows_inc_q[v] <= {{(CNT_W - 1) {1'b0}}, 1'b1};
        rb_ram_rows_dec_q[v] <= {CNT_W{1'b1}};
        rb_wq_rows_inc_q[v]  <= 4'd1;
        rb_wq_rows_dec_q[v]  <= 4'hf;
      end
    end else begin
      for (v = 0; v < NV; v = v + 1) begin
        if (rb_ram_up[v]) begin
          rb_ram_rows_inc_q[v] <= rb_ram_rows_inc_q[v] + {{(CNT_W - 1) {1'b0}}, 1'b1};
          rb_ram_rows_dec_q[v] <= rb_ram_rows_q[v];
        end else if (rb_ram_down[v]) begin
          rb_ram_rows_inc_q[v] <= rb_ram_rows_q[v];
          rb_ram_rows_dec_q[v] <= rb_ram_rows_dec_q[v] - {{(CNT_W - 1) {1'b0}}, 1'b1};
        end
        if (rb_wq_join[v]) begin
          rb_wq_rows_inc_q[v] <= rb_wq_sum_inc[v];
          rb_wq_rows_dec_q[v] <= rb_wq_sum_dec[v];
        end else if (rb_wq_up[v]) begin
          rb_wq_rows_inc_q[v] <= rb_wq_rows_inc_q[v] + 4'd1;
          rb_wq_rows_dec_q[v] <= rb_wq_rows_q[v];
        end else if (rb_wq_down[v]) begin
          rb_wq_rows_inc_q[v] <= rb_wq_rows_q[v];
          rb_wq_rows_dec_q[v] <= rb_wq_rows_dec_q[v] - 4'd1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < NV; v = v + 1) begin
        rb_head_q[v] <= {AW{1'b0}};
        rb_head_next_q[v] <= {AW{1'b0}};
        rb_head_next_new_q[v] <= 1'b0;
        rb_last_q[v] <= {AW{1'b0}};
        rb_ram_rows_q[v] <= {CNT_W{1'b0}};
        rb_wq_rows_q[v] <= 4'd0;
        rb_rd_off_q[v] <= 3'd0;
      end
      rb_ram_nz_q <= {NV{1'b0}};
      rb_ram_many_q <= {NV{1'b0}};
      rb_ram_three_q <= {NV{1'b0}};
      rb_avail_q <= {NV{1'b0}};
    end else if (lc_flush) begin
      for (v = 0; v < NV; v = v + 1) begin
        rb_ram_rows_q[v] <= {CNT_W{1'b0}};
        rb_wq_rows_q[v]  <= 4'd0;
        rb_rd_off_q[v]   <= 3'd0;
      end
      rb_ram_nz_q <= {NV{1'b0}};
      rb_ram_many_q <= {NV{1'b0}};
      rb_ram_three_q <= {NV{1'b0}};
      rb_avail_q <= {NV{1'b0}};
    end else begin
      for (v = 0; v < NV; v = v + 1) begin
        rb_head_q[v] <= rb_head_n[v];
        rb_head_next_q[v] <= rb_head_next_n[v];
        rb_head_next_new_q[v] <= rb_head_next_new_n[v];
        if (rb_app[v]) rb_last_q[v] <= ls_wr_id;
        rb_ram_rows_q[v] <= rb_ram_rows_n[v];
        rb_wq_rows_q[v]  <= rb_wq_rows_n[v];
        rb_rd_off_q[v]   <= rb_rd_off_n[v];
      end
      rb_ram_many_q <= rb_ram_many_n;
      rb_ram_three_q <= rb_ram_three_n;
      rb_ram_nz_q <= rb_ram_nz_n;
      rb_avail_q <= rb_avail_n;
    end
  end

  // Answer the accepted requests two cycles later
  reg [NCONS*3-1:0] rb_req_first;
  reg [NCONS*3-1:0] rb_req_tail_cnt;

  always @* begin
    for (g = 0; g < NCONS; g = g + 1) begin
      rb_req_first[3*g+:3] = rb_rd_off_q[rb_req_vc[g]];
      rb_req_tail_cnt[3*g+:3] = rb_vis_cnt[rb_req_vc[g]];
    end
  end

  assign ls_want_ram = rb_want_ram;
  assign ls_want_tail = rb_want_tail;
  assign ls_req_vc = rb_req_vc_flat;
  assign ls_req_bank = rb_req_bank_flat;
  assign ls_req_row = rb_req_row_flat;
  assign ls_bank_wanted = rb_bank_wanted;
  assign ls_req_first = rb_req_first;
  assign ls_req_tail_cnt = rb_req_tail_cnt;
  assign rb_vc_avail = rb_avail_q;

endmodule
