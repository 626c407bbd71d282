// Receive buffer open message

module tbl_rxbuf_msg (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire up_valid,
    input wire [7:0] up_slot_valid,
    input wire [23:0] up_slot_vc,
    input wire [7:0] up_slot_pool,
    input wire [7:0] up_slot_som,
    input wire [7:0] up_slot_eom,
    input wire up_abort,
    input wire [15:0] up_drop_mask,
    input wire [63:0] up_drop_cnt,
    output wire [15:0] rb_drop_valid,
    output wire [79:0] rb_drop_cnt,
    output wire rb_room_low,
    input wire [8*3-1:0] ms_tail_cnt,
    input wire [8*5-1:0] ms_tail_sum,
    input wire [1:0] ms_held_count,
    input wire ms_wq_valid,
    input wire ms_wq_head_held,
    input wire [4*9-1:0] ms_free_count,
    input wire [6:0] ms_unwritten,
    output wire ms_abort,
    output wire ms_commit,
    output wire [2:0] ms_om_vc,
    output wire ms_om_pool,
    output wire [4:0] ms_om_cnt,
    output wire [2:0] ms_om_start,
    output wire [4:0] ms_abort_slots,
    output wire ms_restore,
    output wire ms_wq_live,
    output wire [7:0] ms_push_last,
    output wire [7:0] ms_push_held,
    output wire [8*3-1:0] ms_vis_cnt,
    output wire ms_om_open_next,
    output wire [2:0] ms_om_vc_next,
    output wire [2:0] ms_om_start_next
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NV = TBL_NUM_VC;
  localparam integer NB = TBL_RB_BANKS;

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

  // Mark the rows that hold slots of the open message. A message that
  // starts in this beat holds the row completed now only when its first slot
  // lies in that row.
  wire [4:0] rb_start_abs = ms_tail_sum[5*rb_last_vc+:5] - rb_open_slots;
  reg [NV-1:0] rb_push_last;
  reg [NV-1:0] rb_push_held;

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      rb_push_last[v] = rb_open_end && (rb_open_vc == v[2:0]);
      rb_push_held[v] = rb_push_last[v] && (!rb_open_new || !rb_start_abs[4] && !rb_start_abs[3]);
    end
  end

  // Count the tail slots a consumer may read: none of the open message, and
  // none of its VC's tail while its first row waits held
  reg [2:0] rb_vis_cnt[0:NV-1];

  always @* begin
    for (v = 0; v < NV; v = v + 1) begin
      if (rb_om_open_q && rb_om_vc_q == v[2:0])
        rb_vis_cnt[v] = (ms_held_count == 2'd0) ? rb_om_start_q : 3'd0;
      else rb_vis_cnt[v] = ms_tail_cnt[3*v+:3];
    end
  end

  // Work out the open message after this beat
  reg rb_om_open_n;
  reg [2:0] rb_om_vc_n;
  reg rb_om_pool_n;
  reg [4:0] rb_om_cnt_n;
  reg [2:0] rb_om_start_n;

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
    for (g = 0; g < NB; g = g + 1) rb_rows_free = rb_rows_free + {2'd0, ms_free_count[9*g+:9]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rb_room_low_q <= 1'b0;
    else rb_room_low_q <= ({rb_rows_free, 3'd0} < {7'd0, ms_unwritten} + 14'd16);
  end

  assign rb_room_low = rb_room_low_q;

  // Drive the other units of the receive buffer
  assign ms_abort = rb_abort;
  assign ms_commit = rb_commit;
  assign ms_om_vc = rb_om_vc_q;
  assign ms_om_pool = rb_om_pool_q;
  assign ms_om_cnt = rb_om_cnt_q;
  assign ms_om_start = rb_om_start_q;
  assign ms_abort_slots = rb_abort ? rb_om_cnt_q : 5'd0;
  assign ms_restore = (ms_held_count != 2'd0);
  assign ms_push_last = rb_push_last;
  assign ms_push_held = rb_push_held;
  assign ms_om_open_next = rb_om_open_n;
  assign ms_om_vc_next = rb_om_vc_n;
  assign ms_om_start_next = rb_om_start_n;

  // Write a held row only in the cycle its message completes
  assign ms_wq_live = ms_wq_valid && (!ms_wq_head_held || rb_commit);

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_vis
      assign ms_vis_cnt[3*gv+:3] = rb_vis_cnt[gv];
    end
  endgenerate

endmodule
