// Receive buffer manager

module tbl_rxbuf #(
    parameter integer NCONS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire up_valid,
    input wire [7:0] up_slot_valid,
    input wire [23:0] up_slot_vc,
    input wire [7:0] up_slot_pool,
    input wire [7:0] up_slot_som,
    input wire [7:0] up_slot_eom,
    input wire [1023:0] up_slots,
    input wire up_abort,
    input wire [15:0] up_drop_mask,
    input wire [63:0] up_drop_cnt,
    output wire [15:0] rb_drop_valid,
    output wire [79:0] rb_drop_cnt,
    output wire rb_room_low,
    output wire [7:0] rb_vc_avail,
    input wire [NCONS-1:0] cn_req_valid,
    input wire [NCONS*3-1:0] cn_req_vc,
    output wire [NCONS-1:0] cn_req_ready,
    output wire [NCONS-1:0] rb_rsp_valid,
    output wire [NCONS*3-1:0] rb_rsp_vc,
    output wire [NCONS*1024-1:0] rb_rsp_row,
    output wire [NCONS*3-1:0] rb_rsp_first,
    output wire [NCONS*4-1:0] rb_rsp_count,
    input wire [NCONS-1:0] cn_free_valid,
    input wire [NCONS*3-1:0] cn_free_vc,
    input wire [NCONS-1:0] cn_free_pool,
    input wire [NCONS*5-1:0] cn_free_cnt,
    output wire ev_overflow
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NV = TBL_NUM_VC;
  localparam integer NB = TBL_RB_BANKS;
  localparam integer RW = TBL_BEAT_W;
  localparam integer AW = TBL_RB_ROW_W;
  localparam integer BANK_AW = AW - 2;
  localparam integer CNT_W = AW + 1;
  localparam integer VPG = NV / NCONS;
  localparam integer VC_LOCAL_I = VPG - 1;
  localparam [2:0] VC_LOCAL = VC_LOCAL_I[2:0];

  integer v;
  integer g;

  // Find the message still open at the end of the beat. Messages are
  // contiguous in the slot stream, so at most one is open on the link.
  wire [7:0] rb_beat_valid = up_valid ? up_slot_valid : 8'd0;
  wire rb_any = |rb_beat_valid;
  reg rb_last_eom;
  reg [2:0] rb_last_vc;
  reg rb_som_seen;
  reg rb_som_pool;
  reg [4:0] rb_open_slots;
  reg [7:0] rb_last_slot;
  reg [7:0] rb_last_som;
  reg [7:0] rb_open_mask;

  // Mark the last valid slot and the last start of a message one-hot, and
  // count the open message's slots of the beat side by side rather than slot
  // after slot
  always @* begin
    for (g = 0; g < 8; g = g + 1) begin
      rb_last_slot[g] = rb_beat_valid[g] && ((rb_beat_valid >> (g + 1)) == 8'd0);
      rb_last_som[g]  = rb_beat_valid[g] && up_slot_som[g] &&
          (((rb_beat_valid & up_slot_som) >> (g + 1)) == 8'd0);
    end
    rb_som_seen = |rb_last_som;
    rb_last_eom = |(rb_last_slot & up_slot_eom);
    rb_som_pool = |(rb_last_som & up_slot_pool);
    rb_last_vc = 3'd0;
    rb_open_mask[0] = !rb_som_seen || rb_last_som[0];
    for (g = 1; g < 8; g = g + 1) rb_open_mask[g] = rb_open_mask[g-1] || rb_last_som[g];
    rb_open_slots = 5'd0;
    for (g = 0; g < 8; g = g + 1) begin
      if (rb_last_slot[g]) rb_last_vc = rb_last_vc | up_slot_vc[3*g+:3];
      rb_open_slots = rb_open_slots + {4'd0, rb_beat_valid[g] && rb_open_mask[g]};
    end
  end

  // Open message: its VC and pool, the slots written so far and the tail
  // position of its first slot. Its slots are not visible to the consumer,
  // and its rows wait held in the row-write queue.
  reg rb_om_open_q;
  reg [2:0] rb_om_vc_q;
  reg rb_om_pool_q;
  reg [4:0] rb_om_cnt_q;
  reg [2:0] rb_om_start_q;

  wire rb_abort = up_valid && up_abort && rb_om_open_q;
  wire rb_commit = rb_om_open_q && !rb_abort && |(rb_beat_valid & up_slot_eom);
  wire rb_open_end = rb_any ? !rb_last_eom : (rb_om_open_q && !rb_abort);
  wire rb_open_new = rb_any && !rb_last_eom && rb_som_seen;
  wire [2:0] rb_open_vc = rb_open_new ? rb_last_vc : rb_om_vc_q;

  // Gather slots in tail rows
  wire [NV*RW-1:0] rb_tail_row;
  wire [NV*3-1:0] rb_tail_cnt;
  wire [NV*3-1:0] rb_tail_cnt_next;
  wire [NV*5-1:0] rb_tail_sum;
  wire [NV-1:0] rb_done;
  wire [1:0] rb_held_count;
  wire [RW-1:0] rb_held_row;
  wire [NV*RW-1:0] rb_done_row;

  tbl_rxbuf_gather u_gather (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .up_valid        (up_valid),
      .up_slot_valid   (up_slot_valid),
      .up_slot_vc      (up_slot_vc),
      .up_slots        (up_slots),
      .ga_abort        (rb_abort),
      .ga_abort_vc     (rb_om_vc_q),
      .ga_abort_cnt    (rb_om_start_q),
      .ga_restore      (rb_held_count != 2'd0),
      .ga_restore_row  (rb_held_row),
      .ga_tail_row     (rb_tail_row),
      .ga_tail_cnt     (rb_tail_cnt),
      .ga_tail_cnt_next(rb_tail_cnt_next),
      .ga_tail_sum     (rb_tail_sum),
      .ga_done         (rb_done),
      .ga_done_row     (rb_done_row)
  );

  // Mark the rows that hold slots of the open message. A message that
  // starts in this beat holds the row completed now only when its first slot
  // lies in that row.
  wire [4:0] rb_start_abs = rb_tail_sum[5*rb_last_vc+:5] - rb_open_slots;
  reg [NV-1:0] rb_push_last;
  reg [NV-1:0] rb_push_held;

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      rb_push_last[v] = rb_open_end && (rb_open_vc == v[2:0]);
      rb_push_held[v] = rb_push_last[v] && (!rb_open_new || !rb_start_abs[4] && !rb_start_abs[3]);
    end
  end

  // Queue full rows for the banks. The drop flag, counts and steal flag are
  // read by the bound checker and the unit testbench only.
  wire [NV-1:0] rb_push_taken;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rb_wq_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rb_wq_valid;
  wire [2:0] rb_wq_vc;
  wire [RW-1:0] rb_wq_row;
  wire rb_wq_head_held;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] rb_wq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rb_wr_en;
  wire rb_must_write;

  tbl_rxbuf_wq u_wq (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .wq_push      (rb_done),
      .wq_stage_row (rb_done_row),
      .wq_push_last (rb_push_last),
      .wq_push_held (rb_push_held),
      .wq_push_taken(rb_push_taken),
      .wq_commit    (rb_commit),
      .wq_abort     (rb_abort),
      .wq_held_count(rb_held_count),
      .wq_held_row  (rb_held_row),
      .wq_drop      (rb_wq_drop),
      .wq_pop       (rb_wr_en),
      .wq_pop_sure  (rb_must_write),
      .wq_head_valid(rb_wq_valid),
      .wq_head_vc   (rb_wq_vc),
      .wq_head_row  (rb_wq_row),
      .wq_head_held (rb_wq_head_held),
      .wq_count     (rb_wq_count)
  );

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

  // Count the tail slots a consumer may read: none of the open message, and
  // none of its VC's tail while its first row waits held
  reg [2:0] rb_vis_cnt[0:NV-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      if (rb_om_open_q && rb_om_vc_q == v[2:0])
        rb_vis_cnt[v] = (rb_held_count == 2'd0) ? rb_om_start_q : 3'd0;
      else rb_vis_cnt[v] = rb_tail_cnt[3*v+:3];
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

  // Grant the banks and write the queued rows. The VCs read, the free
  // counts and the steal flag are read by the bound checker and the unit
  // testbench only.
  wire [NCONS-1:0] rb_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NB-1:0] rb_rd_en;
  wire [NB*BANK_AW-1:0] rb_rd_row;
  wire [NB*3-1:0] rb_rd_vc;
  wire [NB*9-1:0] rb_free_count;
  wire [NB-1:0] rb_wr_bank_oh;
  wire rb_wr_steal;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] rb_unwritten;
  wire [AW-1:0] rb_wr_id;
  wire [NB*RW-1:0] rb_bank_rdata;

  // A held row is written only in the cycle its message completes
  wire rb_wq_live = rb_wq_valid && (!rb_wq_head_held || rb_commit);

  tbl_rxbuf_bank #(
      .NCONS(NCONS)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (lc_flush),
      .up_valid      (up_valid),
      .up_slot_valid (up_slot_valid),
      .bk_abort_slots(rb_abort ? rb_om_cnt_q : 5'd0),
      .bk_wq_valid   (rb_wq_live),
      .bk_wq_row     (rb_wq_row),
      .bk_want_ram   (rb_want_ram),
      .bk_req_vc     (rb_req_vc_flat),
      .bk_req_bank   (rb_req_bank_flat),
      .bk_req_row    (rb_req_row_flat),
      .bk_bank_wanted(rb_bank_wanted),
      .bk_must_write (rb_must_write),
      .bk_grant      (rb_grant),
      .bk_rd_en      (rb_rd_en),
      .bk_rd_row     (rb_rd_row),
      .bk_rd_vc      (rb_rd_vc),
      .bk_wr_en      (rb_wr_en),
      .bk_wr_bank_oh (rb_wr_bank_oh),
      .bk_wr_id      (rb_wr_id),
      .bk_wr_steal   (rb_wr_steal),
      .bk_unwritten  (rb_unwritten),
      .bk_bank_rdata (rb_bank_rdata),
      .bk_free_count (rb_free_count)
  );

  assign cn_req_ready = rb_grant | rb_want_tail;


  // Link the written row behind the last row of its VC. Each bank keeps the
  // successors of its own rows. The link is registered and written a cycle
  // later, which keeps the late row choice off the wide array write, and a
  // lookup of the link in that cycle takes it from the register.
  reg rb_link_we_s1;
  reg [AW-1:0] rb_link_at_s1;
  reg [AW-1:0] rb_link_id_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rb_link_we_s1 <= 1'b0;
    else rb_link_we_s1 <= rb_wr_en && rb_ram_nz_q[rb_wq_vc];
  end

  always @(posedge clk) begin
    rb_link_at_s1 <= rb_last_q[rb_wq_vc];
    rb_link_id_s1 <= rb_wr_id;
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

  // Work out the open message after this beat
  reg rb_om_open_n;
  reg [2:0] rb_om_vc_n;
  reg rb_om_pool_n;
  reg [4:0] rb_om_cnt_n;
  reg [2:0] rb_om_start_n;
  wire rb_held_in = |(rb_push_taken & rb_push_held);
  wire rb_held_none_next = !rb_held_in && (rb_commit || rb_abort || rb_held_count == 2'd0);
  reg [2:0] rb_vis_next[0:NV-1];

  always @* begin
    rb_om_open_n  = rb_open_end;
    rb_om_vc_n    = rb_om_vc_q;
    rb_om_pool_n  = rb_om_pool_q;
    rb_om_cnt_n   = rb_om_cnt_q;
    rb_om_start_n = rb_om_start_q;
    if (rb_open_new) begin
      rb_om_vc_n    = rb_last_vc;
      rb_om_pool_n  = rb_som_pool;
      rb_om_cnt_n   = rb_open_slots;
      rb_om_start_n = rb_start_abs[2:0];
    end else if (rb_open_end) begin
      rb_om_cnt_n = rb_om_cnt_q + rb_open_slots;
    end
    for (v = 0; v < NV; v = v + 1) begin
      if (rb_om_open_n && rb_om_vc_n == v[2:0])
        rb_vis_next[v] = rb_held_none_next ? rb_om_start_n : 3'd0;
      else rb_vis_next[v] = rb_tail_cnt_next[3*v+:3];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_om_open_q  <= 1'b0;
      rb_om_vc_q    <= 3'd0;
      rb_om_pool_q  <= 1'b0;
      rb_om_cnt_q   <= 5'd0;
      rb_om_start_q <= 3'd0;
    end else if (lc_flush) begin
      rb_om_open_q <= 1'b0;
    end else begin
      rb_om_open_q  <= rb_om_open_n;
      rb_om_vc_q    <= rb_om_vc_n;
      rb_om_pool_q  <= rb_om_pool_n;
      rb_om_cnt_q   <= rb_om_cnt_n;
      rb_om_start_q <= rb_om_start_n;
    end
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
      rb_cons_ram[v] = rb_grant[v/VPG] && (rb_req_vc[v/VPG] == v[2:0]);
      rb_cons_next_next[v] = rb_grp_next_next[v/VPG];
      rb_cons_tail[v] = 1'b0;
      for (g = 0; g < NCONS; g = g + 1) begin
        if (rb_want_tail[g] && rb_req_vc[g] == v[2:0]) rb_cons_tail[v] = 1'b1;
      end
      rb_app[v] = rb_wr_en && (rb_wq_vc == v[2:0]);

      if (rb_cons_ram[v] && rb_ram_many_q[v]) rb_head_n[v] = rb_head_next[v];
      else if (rb_app[v] && (rb_cons_ram[v] || !rb_ram_nz_q[v])) rb_head_n[v] = rb_wr_id;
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
      rb_wq_counted[v] = rb_push_taken[v] && !rb_push_held[v];
      rb_wq_join[v] = rb_commit && (rb_om_vc_q == v[2:0]) && (rb_held_count != 2'd0);
      rb_wq_up[v] = rb_wq_counted[v] && !rb_app[v];
      rb_wq_down[v] = rb_app[v] && !rb_wq_counted[v];

      // Add the held rows from registers, and let the late row counted and row written
      // only choose among the sums and their neighbours
      rb_wq_held_sum[v] = rb_wq_rows_q[v] + {2'd0, rb_held_count};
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
        if (rb_app[v]) rb_last_q[v] <= rb_wr_id;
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
  reg [ NCONS*3-1:0] rb_req_first;
  reg [ NCONS*3-1:0] rb_req_tail_cnt;
  reg [NCONS*RW-1:0] rb_req_tail_row;

  always @* begin
    for (g = 0; g < NCONS; g = g + 1) begin
      rb_req_first[3*g+:3] = rb_rd_off_q[rb_req_vc[g]];
      rb_req_tail_cnt[3*g+:3] = rb_vis_cnt[rb_req_vc[g]];
      rb_req_tail_row[RW*g+:RW] = rb_tail_row[RW*rb_req_vc[g]+:RW];
    end
  end

  tbl_rxbuf_rsp #(
      .NCONS(NCONS)
  ) u_rsp (
      .clk         (clk),
      .rst_n       (rst_n),
      .rs_accept   (cn_req_valid & cn_req_ready),
      .rs_tail     (rb_want_tail),
      .rs_vc       (rb_req_vc_flat),
      .rs_bank     (rb_req_bank_flat),
      .rs_first    (rb_req_first),
      .rs_tail_cnt (rb_req_tail_cnt),
      .rs_tail_row (rb_req_tail_row),
      .rs_bank_row (rb_bank_rdata),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp_vc   (rb_rsp_vc),
      .rb_rsp_row  (rb_rsp_row),
      .rb_rsp_first(rb_rsp_first),
      .rb_rsp_count(rb_rsp_count)
  );

  assign rb_vc_avail = rb_avail_q;

  // Credit every slot dropped in the unpacker or taken back by an abort to
  // its own (VC, pool) pair, as a consumer's free would be
  reg [4:0] rb_drop_cnt_q[0:2*NV-1];
  reg [2*NV-1:0] rb_drop_valid_q;
  integer pr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_drop_valid_q <= {2 * NV{1'b0}};
      for (pr = 0; pr < 2 * NV; pr = pr + 1) rb_drop_cnt_q[pr] <= 5'd0;
    end else begin
      for (pr = 0; pr < 2 * NV; pr = pr + 1) begin
        rb_drop_cnt_q[pr] <= ((up_valid && up_drop_mask[pr]) ? {1'b0, up_drop_cnt[4*pr+:4]} : 5'd0) +
            ((rb_abort && {rb_om_vc_q, rb_om_pool_q} == pr[3:0]) ? rb_om_cnt_q : 5'd0);
        rb_drop_valid_q[pr] <= !lc_flush && ((up_valid && up_drop_mask[pr]) ||
            (rb_abort && {rb_om_vc_q, rb_om_pool_q} == pr[3:0]));
      end
    end
  end

  genvar gp;
  generate
    for (gp = 0; gp < 2 * NV; gp = gp + 1) begin : g_drop
      assign rb_drop_cnt[5*gp+:5] = rb_drop_cnt_q[gp];
    end
  endgenerate

  assign rb_drop_valid = rb_drop_valid_q;

  // Stop taking messages while the free rows could not take the slots not yet
  // written (8Q + S) and two more beats. The flag is formed from registers
  // and reaches the unpacker's second stage a cycle later, so the beats of two
  // cycles still come in. A sender within its credits never sets it, because
  // the pools hold 1,008 rows and each VC's head row wastes at most 7 slots.
  reg [10:0] rb_rows_free;
  reg rb_room_low_q;

  always @* begin
    rb_rows_free = 11'd0;
    for (g = 0; g < NB; g = g + 1) rb_rows_free = rb_rows_free + {2'd0, rb_free_count[9*g+:9]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rb_room_low_q <= 1'b0;
    else rb_room_low_q <= ({rb_rows_free, 3'd0} < {7'd0, rb_unwritten} + 14'd16);
  end

  assign rb_room_low = rb_room_low_q;

  // Count pool occupancy
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16*TBL_CNT_W-1:0] rb_occ;
  wire [TBL_CNT_W:0] rb_occ_shared;
  /* verilator lint_on UNUSEDSIGNAL */

  tbl_rxbuf_occ #(
      .NCONS(NCONS + 1)
  ) u_occ (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .up_valid     (up_valid),
      .up_slot_valid(up_slot_valid),
      .up_slot_vc   (up_slot_vc),
      .up_slot_pool (up_slot_pool),
      .cn_free_valid({rb_abort, cn_free_valid}),
      .cn_free_vc   ({rb_om_vc_q, cn_free_vc}),
      .cn_free_pool ({rb_om_pool_q, cn_free_pool}),
      .cn_free_cnt  ({rb_om_cnt_q, cn_free_cnt}),
      .oc_occ       (rb_occ),
      .oc_shared    (rb_occ_shared),
      .ev_overflow  (ev_overflow)
  );

endmodule
