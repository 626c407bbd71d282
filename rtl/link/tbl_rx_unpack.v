// Receive unpacker

module tbl_rx_unpack (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire ru_valid,
    input wire ru_beat,
    input wire [1023:0] ru_data,
    input wire [29:0] ru_kinds,
    output wire up_valid,
    output wire [7:0] up_slot_valid,
    output wire [23:0] up_slot_vc,
    output wire [7:0] up_slot_pool,
    output wire [7:0] up_slot_som,
    output wire [7:0] up_slot_eom,
    output wire [1023:0] up_slots,
    output wire up_abort,
    output wire [15:0] up_drop_mask,
    output wire [63:0] up_drop_cnt,
    input wire rb_room_low,
    output wire ev_malformed,
    output wire ev_nofit
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS = TBL_BEAT_SLOTS;
  localparam integer LEFT_W = TBL_MSG_LEN_W;
  localparam integer STRB_W = 2;
  localparam integer PRE_W = 4;

  // Pick each slot's kind, slot 0 of beat 0 being control
  wire [2*TBL_FLIT_SLOTS-1:0] up_flit_kinds = {ru_kinds, TBL_SK_EMPTY};
  wire [2*NS-1:0] up_kind = ru_beat ? up_flit_kinds[2*NS+:2*NS] : up_flit_kinds[0+:2*NS];
  integer s;

  // Decode every slot as a header
  reg [NS-1:0] up_hdr_bad;
  reg [NS*LEFT_W-1:0] up_hdr_total;
  reg [NS*STRB_W-1:0] up_hdr_strobes;
  reg [TBL_MSG_LEN_W-1:0] up_hdr_len;

  always @* begin
    for (s = 0; s < NS; s = s + 1) begin
      up_hdr_len = ru_data[TBL_SLOT_W*s+TBL_H_LEN_LSB+:TBL_MSG_LEN_W];
      up_hdr_bad[s] = (up_hdr_len > TBL_MSG_MAX_DATA[TBL_MSG_LEN_W-1:0]);
      if (!ru_data[TBL_SLOT_W*s+TBL_H_PARTIAL]) up_hdr_strobes[STRB_W*s+:STRB_W] = 2'd0;
      else if (up_hdr_len > 5'd8) up_hdr_strobes[STRB_W*s+:STRB_W] = 2'd2;
      else up_hdr_strobes[STRB_W*s+:STRB_W] = 2'd1;
      up_hdr_total[LEFT_W*s+:LEFT_W] = up_hdr_len + {3'd0, up_hdr_strobes[STRB_W*s+:STRB_W]};
    end
  end

  // Parse the beat from its first header on. The slots before it belong to
  // the message carried in from the previous beat and are resolved in the
  // second stage. Each slot is judged against the last header before it and
  // the number of data slots between them, all worked out side by side, so
  // no slot waits for the result of the slot before it.
  reg [NS-1:0] up_is_hdr;
  reg [NS-1:0] up_is_data;
  reg [NS-1:0] up_is_strb;
  reg [2:0] up_between[0:NS-1][0:NS-1];
  reg [NS-1:0] up_last_before[0:NS-1];
  reg [NS-1:0] up_last_upto[0:NS-1];
  reg [NS-1:0] up_alive[0:NS-1];
  reg [NS-1:0] up_fits[0:NS-1];
  reg up_order_ok;
  integer h;
  integer j;

  always @* begin
    for (s = 0; s < NS; s = s + 1) begin
      up_is_hdr[s]  = (up_kind[2*s+:2] == TBL_SK_HDR);
      up_is_strb[s] = (up_kind[2*s+:2] == TBL_SK_STRB);
      up_is_data[s] = (up_kind[2*s+:2] == TBL_SK_DATA) || up_is_strb[s];
    end

    // Count the data slots strictly between each header place h and slot s
    for (h = 0; h < NS; h = h + 1) begin
      for (s = 0; s < NS; s = s + 1) begin
        up_between[h][s] = 3'd0;
        for (j = h + 1; j < s; j = j + 1)
        up_between[h][s] = up_between[h][s] + {2'd0, up_is_data[j]};
      end
    end

    // Find the last header before each slot, and the last one up to it
    for (s = 0; s < NS; s = s + 1) begin
      for (h = 0; h < NS; h = h + 1) begin
        up_last_before[s][h] = (h < s) && up_is_hdr[h];
        for (j = h + 1; j < s; j = j + 1) if (up_is_hdr[j]) up_last_before[s][h] = 1'b0;
        up_last_upto[s][h] = (h == s) ? up_is_hdr[s] : (up_last_before[s][h] && !up_is_hdr[s]);
      end
    end

    // Judge each slot as the next slot of the message of header h: the message is still
    // open before it, and it has the kind that the strobe count asks for
    for (h = 0; h < NS; h = h + 1) begin
      for (s = 0; s < NS; s = s + 1) begin
        up_order_ok = 1'b1;
        for (j = h + 1; j < s; j = j + 1) begin
          if (up_is_data[j] && (up_is_strb[j] != ({1'b0, up_between[h][j]} <
              {2'd0, up_hdr_strobes[STRB_W*h+:STRB_W]})))
            up_order_ok = 1'b0;
        end
        up_alive[h][s] = (h < s) && !up_hdr_bad[h] && up_order_ok &&
            ({2'd0, up_between[h][s]} < up_hdr_total[LEFT_W*h+:LEFT_W]);
        up_fits[h][s] = up_alive[h][s] && (up_is_strb[s] == ({1'b0, up_between[h][s]} <
            {2'd0, up_hdr_strobes[STRB_W*h+:STRB_W]}));
      end
    end
  end

  // Judge each message of the beat whole: a message is bad when its header
  // is, when a slot of the wrong kind comes while it is open, or when a
  // header comes while it is open
  reg [NS-1:0] up_msg_bad;

  always @* begin
    for (h = 0; h < NS; h = h + 1) begin
      up_msg_bad[h] = up_hdr_bad[h];
      for (s = 0; s < NS; s = s + 1) begin
        if (up_last_before[s][h] && up_alive[h][s] &&
            (up_is_hdr[s] || (up_is_data[s] && !up_fits[h][s])))
          up_msg_bad[h] = 1'b1;
      end
    end
  end

  // Gather the slot results
  reg up_seen;
  reg [LEFT_W-1:0] up_left_count;
  reg [STRB_W-1:0] up_strb_count;
  reg [TBL_VC_W-1:0] up_vc;
  reg up_pool;
  reg [NS-1:0] up_valid_l;
  reg [NS-1:0] up_som_l;
  reg [NS-1:0] up_eom_l;
  reg [NS*TBL_VC_W-1:0] up_vc_l;
  reg [NS-1:0] up_pool_l;
  reg [NS-1:0] up_pre;
  reg [NS-1:0] up_pre_strb;
  reg [NS*PRE_W-1:0] up_pre_pos;
  reg [PRE_W-1:0] up_pre_count;
  reg [3:0] up_after;
  reg up_last_ok;
  reg up_tail_ok;
  reg up_stray_new;

  always @* begin
    up_stray_new = 1'b0;
    up_pre_count = {PRE_W{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      up_valid_l[s] = 1'b0;
      up_som_l[s] = 1'b0;
      up_eom_l[s] = 1'b0;
      up_pre[s] = 1'b0;
      up_pre_strb[s] = 1'b0;
      up_pre_pos[PRE_W*s+:PRE_W] = {PRE_W{1'b0}};
      up_vc_l[TBL_VC_W*s+:TBL_VC_W] = {TBL_VC_W{1'b0}};
      up_pool_l[s] = 1'b0;
      for (h = 0; h < NS; h = h + 1) begin
        if (up_last_upto[s][h]) begin
          up_vc_l[TBL_VC_W*s+:TBL_VC_W] = ru_data[TBL_SLOT_W*h+TBL_H_VC_LSB+:TBL_VC_W];
          up_pool_l[s] = ru_data[TBL_SLOT_W*h+TBL_H_POOL];
        end
      end

      if (up_is_hdr[s]) begin
        up_valid_l[s] = !up_msg_bad[s];
        up_som_l[s]   = !up_hdr_bad[s];
        up_eom_l[s]   = !up_hdr_bad[s] && (up_hdr_total[LEFT_W*s+:LEFT_W] == {LEFT_W{1'b0}});
      end else if (up_is_data[s]) begin
        if (up_last_before[s] == {NS{1'b0}}) begin
          up_pre[s] = 1'b1;
          up_pre_strb[s] = up_is_strb[s];
          up_pre_count = up_pre_count + 1'b1;
          up_pre_pos[PRE_W*s+:PRE_W] = up_pre_count;
        end else begin
          for (h = 0; h < NS; h = h + 1) begin
            if (up_last_before[s][h] && up_fits[h][s] && !up_msg_bad[h]) begin
              up_valid_l[s] = 1'b1;
              up_eom_l[s]   = ({2'd0, up_between[h][s]} + 5'd1 == up_hdr_total[LEFT_W*h+:LEFT_W]);
            end
            // A slot past the end of a good message starts a run of its own
            if (up_last_before[s][h] && !up_fits[h][s] && !up_msg_bad[h]) up_stray_new = 1'b1;
          end
        end
      end
    end

    // Carry the message of the last header out of the beat. The counts are
    // registered without the check that its slots fit, which is applied in
    // the second stage to keep the slot checks off the count arithmetic.
    up_seen = |up_is_hdr;
    up_vc = up_vc_l[TBL_VC_W*(NS-1)+:TBL_VC_W];
    up_pool = up_pool_l[NS-1];
    up_left_count = {LEFT_W{1'b0}};
    up_strb_count = {STRB_W{1'b0}};
    up_tail_ok = 1'b0;
    for (h = 0; h < NS; h = h + 1) begin
      up_after   = 4'd0;
      up_last_ok = !up_hdr_bad[h];
      for (j = h + 1; j < NS; j = j + 1) begin
        up_after = up_after + {3'd0, up_is_data[j]};
        if (up_is_data[j] && !up_fits[h][j]) up_last_ok = 1'b0;
      end
      if (up_last_upto[NS-1][h]) begin
        up_tail_ok = up_last_ok;
        if ({1'b0, up_after} < up_hdr_total[LEFT_W*h+:LEFT_W]) begin
          up_left_count = up_hdr_total[LEFT_W*h+:LEFT_W] - {1'b0, up_after};
          if (up_after < {2'd0, up_hdr_strobes[STRB_W*h+:STRB_W]})
            up_strb_count = up_hdr_strobes[STRB_W*h+:STRB_W] - up_after[STRB_W-1:0];
        end
      end
    end
  end

  // Register the first stage
  reg up_valid_s1;
  reg [TBL_BEAT_W-1:0] up_data_s1;
  reg up_seen_s1;
  reg [LEFT_W-1:0] up_left_s1;
  reg [STRB_W-1:0] up_strb_s1;
  reg up_tail_ok_s1;
  reg [TBL_VC_W-1:0] up_vc_s1;
  reg up_pool_s1;
  reg [NS-1:0] up_valid_l_s1;
  reg [NS-1:0] up_som_l_s1;
  reg [NS-1:0] up_eom_l_s1;
  reg [NS*TBL_VC_W-1:0] up_vc_l_s1;
  reg [NS-1:0] up_pool_l_s1;
  reg [NS-1:0] up_pre_s1;
  reg [NS-1:0] up_pre_strb_s1;
  reg [NS*PRE_W-1:0] up_pre_pos_s1;
  reg [PRE_W-1:0] up_pre_count_s1;
  reg [NS-1:0] up_used_s1;
  reg up_ev_in_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_valid_s1 <= 1'b0;
    end else begin
      up_valid_s1 <= ru_valid & ~lc_flush;
    end
  end

  always @(posedge clk) begin
    if (ru_valid) begin
      up_data_s1 <= ru_data;
      up_seen_s1 <= up_seen;
      up_left_s1 <= up_left_count;
      up_strb_s1 <= up_strb_count;
      up_tail_ok_s1 <= up_tail_ok;
      up_vc_s1 <= up_vc;
      up_pool_s1 <= up_pool;
      up_valid_l_s1 <= up_valid_l;
      up_som_l_s1 <= up_som_l;
      up_eom_l_s1 <= up_eom_l;
      up_vc_l_s1 <= up_vc_l;
      up_pool_l_s1 <= up_pool_l;
      up_pre_s1 <= up_pre;
      up_pre_strb_s1 <= up_pre_strb;
      up_pre_pos_s1 <= up_pre_pos;
      up_pre_count_s1 <= up_pre_count;
      up_used_s1 <= up_is_hdr | up_is_data;
      up_ev_in_s1 <= |(up_is_hdr & up_msg_bad) || up_stray_new;
    end
  end

  // Resolve the slots ahead of the first header against the carried message
  reg up_carry_q;
  reg [LEFT_W-1:0] up_carry_left_q;
  reg [STRB_W-1:0] up_carry_strb_q;
  reg [TBL_VC_W-1:0] up_carry_vc_q;
  reg up_carry_pool_q;
  reg up_discard_q;

  reg [NS-1:0] up_slot_valid_d;
  reg [NS-1:0] up_slot_som_d;
  reg [NS-1:0] up_slot_eom_d;
  reg [NS*TBL_VC_W-1:0] up_slot_vc_d;
  reg [NS-1:0] up_slot_pool_d;
  reg up_covered;
  reg up_mismatch;
  reg up_killed;
  reg up_pre_stray;
  reg [LEFT_W-1:0] up_pos;

  always @* begin
    up_killed = 1'b0;
    up_pre_stray = 1'b0;
    for (s = 0; s < NS; s = s + 1) begin
      up_pos = {1'b0, up_pre_pos_s1[PRE_W*s+:PRE_W]};
      up_covered = up_carry_q & (up_pos <= up_carry_left_q);
      up_mismatch = up_pre_strb_s1[s] ^ (up_pos <= {3'd0, up_carry_strb_q});
      if (up_pre_s1[s]) begin
        up_slot_valid_d[s] = up_covered & ~up_mismatch;
        up_slot_som_d[s] = 1'b0;
        up_slot_eom_d[s] = up_covered & ~up_mismatch & (up_pos == up_carry_left_q);
        up_slot_vc_d[TBL_VC_W*s+:TBL_VC_W] = up_carry_vc_q;
        up_slot_pool_d[s] = up_carry_pool_q;
        if (!up_covered) up_pre_stray = 1'b1;
        if (up_covered && up_mismatch) up_killed = 1'b1;
      end else begin
        up_slot_valid_d[s] = up_valid_l_s1[s];
        up_slot_som_d[s] = up_som_l_s1[s];
        up_slot_eom_d[s] = up_eom_l_s1[s];
        up_slot_vc_d[TBL_VC_W*s+:TBL_VC_W] = up_vc_l_s1[TBL_VC_W*s+:TBL_VC_W];
        up_slot_pool_d[s] = up_pool_l_s1[s];
      end
    end
  end

  // Abort the carried message when a slot of the wrong kind or a header
  // comes while it is open, or when the buffer is short of rows. Its slots
  // in this beat are dropped with it.
  wire [LEFT_W-1:0] up_pre_total = {1'b0, up_pre_count_s1};
  wire up_carry_open = up_carry_q & ~up_killed & (up_carry_left_q > up_pre_total);
  wire up_cut = up_seen_s1 & up_carry_open;
  wire up_abort_bad = up_carry_q & (up_killed | up_cut);
  wire up_abort_d = up_abort_bad | (up_carry_q & rb_room_low);
  wire [NS-1:0] up_keep = up_slot_valid_d & ~({NS{up_abort_d}} & up_pre_s1) & {NS{~rb_room_low}};
  wire [NS-1:0] up_drop = up_used_s1 & ~up_keep;
  wire up_malformed = ~rb_room_low & (up_abort_bad | up_ev_in_s1 | (up_pre_stray & ~up_discard_q));
  wire up_nofit = rb_room_low & (up_carry_q | up_seen_s1);
  wire [LEFT_W-1:0] up_carry_left_d = up_carry_left_q - up_pre_total;
  wire [STRB_W-1:0] up_carry_strb_d = ({3'd0, up_carry_strb_q} > up_pre_total) ?
      up_carry_strb_q - up_pre_total[STRB_W-1:0] : {STRB_W{1'b0}};

  // Stay in the discard state while the last slot of the beat was dropped
  reg up_last_dropped;
  reg up_any_used;

  always @* begin
    up_last_dropped = 1'b0;
    up_any_used = |up_used_s1;
    for (s = 0; s < NS; s = s + 1) if (up_used_s1[s]) up_last_dropped = up_drop[s];
  end

  // Count the dropped slots per (VC, pool) pair, each charged to the pair of
  // the last header before it
  reg [3:0] up_drop_cnt_d[0:2*TBL_NUM_VC-1];
  integer p;

  always @* begin
    for (p = 0; p < 2 * TBL_NUM_VC; p = p + 1) begin
      up_drop_cnt_d[p] = 4'd0;
      for (s = 0; s < NS; s = s + 1) begin
        if (up_drop[s] && {up_slot_vc_d[TBL_VC_W*s+:TBL_VC_W], up_slot_pool_d[s]} == p[3:0])
          up_drop_cnt_d[p] = up_drop_cnt_d[p] + 4'd1;
      end
    end
  end

  // Update the carried message at the end of each beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_carry_q <= 1'b0;
      up_carry_left_q <= {LEFT_W{1'b0}};
      up_carry_strb_q <= {STRB_W{1'b0}};
      up_carry_vc_q <= {TBL_VC_W{1'b0}};
      up_carry_pool_q <= 1'b0;
      up_discard_q <= 1'b0;
    end else if (lc_flush) begin
      up_carry_q <= 1'b0;
      up_carry_left_q <= {LEFT_W{1'b0}};
      up_carry_strb_q <= {STRB_W{1'b0}};
      up_carry_vc_q <= {TBL_VC_W{1'b0}};
      up_carry_pool_q <= 1'b0;
      up_discard_q <= 1'b0;
    end else if (up_valid_s1) begin
      up_discard_q <= up_any_used ? up_last_dropped : (up_discard_q | up_abort_d);
      if (up_seen_s1) begin
        up_carry_q <= up_tail_ok_s1 && (up_left_s1 != {LEFT_W{1'b0}}) && !rb_room_low;
        up_carry_left_q <= up_tail_ok_s1 ? up_left_s1 : {LEFT_W{1'b0}};
        up_carry_strb_q <= up_tail_ok_s1 ? up_strb_s1 : {STRB_W{1'b0}};
        up_carry_vc_q <= up_vc_s1;
        up_carry_pool_q <= up_pool_s1;
      end else begin
        up_carry_q <= up_carry_open & ~rb_room_low;
        up_carry_left_q <= up_carry_open ? up_carry_left_d : {LEFT_W{1'b0}};
        up_carry_strb_q <= up_carry_open ? up_carry_strb_d : {STRB_W{1'b0}};
      end
    end
  end

  // Register the outputs
  reg up_valid_s2;
  reg [NS-1:0] up_slot_valid_s2;
  reg [NS-1:0] up_slot_som_s2;
  reg [NS-1:0] up_slot_eom_s2;
  reg [NS*TBL_VC_W-1:0] up_slot_vc_s2;
  reg [NS-1:0] up_slot_pool_s2;
  reg [TBL_BEAT_W-1:0] up_slots_s2;
  reg up_malformed_s2;
  reg up_nofit_s2;
  reg up_abort_s2;
  reg [2*TBL_NUM_VC-1:0] up_drop_mask_s2;
  reg [8*TBL_NUM_VC-1:0] up_drop_cnt_s2;

  wire up_take_s1 = up_valid_s1 & ~lc_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_valid_s2 <= 1'b0;
      up_slot_valid_s2 <= {NS{1'b0}};
      up_malformed_s2 <= 1'b0;
      up_nofit_s2 <= 1'b0;
      up_abort_s2 <= 1'b0;
      up_drop_mask_s2 <= {2 * TBL_NUM_VC{1'b0}};
    end else begin
      up_valid_s2 <= up_take_s1;
      up_slot_valid_s2 <= up_take_s1 ? up_keep : {NS{1'b0}};
      up_malformed_s2 <= up_take_s1 & up_malformed;
      up_nofit_s2 <= up_take_s1 & up_nofit;
      up_abort_s2 <= up_take_s1 & up_abort_d;
      for (p = 0; p < 2 * TBL_NUM_VC; p = p + 1)
      up_drop_mask_s2[p] <= up_take_s1 && (up_drop_cnt_d[p] != 4'd0);
    end
  end

  always @(posedge clk) begin
    if (up_valid_s1) begin
      up_slot_som_s2 <= up_slot_som_d & up_keep;
      up_slot_eom_s2 <= up_slot_eom_d & up_keep;
      up_slot_vc_s2 <= up_slot_vc_d;
      up_slot_pool_s2 <= up_slot_pool_d;
      up_slots_s2 <= up_data_s1;
      for (p = 0; p < 2 * TBL_NUM_VC; p = p + 1) up_drop_cnt_s2[4*p+:4] <= up_drop_cnt_d[p];
    end
  end

  // Hold back slots of the old session in the flush cycle
  assign up_valid = up_valid_s2 & ~lc_flush;
  assign up_slot_valid = up_slot_valid_s2 & {NS{~lc_flush}};
  assign up_slot_som = up_slot_som_s2;
  assign up_slot_eom = up_slot_eom_s2;
  assign up_slot_vc = up_slot_vc_s2;
  assign up_slot_pool = up_slot_pool_s2;
  assign up_slots = up_slots_s2;
  assign up_abort = up_abort_s2 & ~lc_flush;
  assign up_drop_mask = up_drop_mask_s2 & {2 * TBL_NUM_VC{~lc_flush}};
  assign up_drop_cnt = up_drop_cnt_s2;
  assign ev_malformed = up_malformed_s2 & ~lc_flush;
  assign ev_nofit = up_nofit_s2 & ~lc_flush;

endmodule
