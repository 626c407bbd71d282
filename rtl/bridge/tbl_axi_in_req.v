// Inbound bridge request parser

module tbl_axi_in_req #(
    parameter integer DEC_W = 29
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [1023:0] hd_row,
    input wire [8*DEC_W-1:0] hd_dec,
    input wire [2:0] hd_fst,
    input wire [3:0] hd_end,
    input wire hd_valid,
    input wire [3:0] vc_rows,
    input wire [3:0] vc_last,
    output wire [1:0] pr_vc,
    output wire [1:0] pr_vc_next,
    output wire pr_move,
    output wire [1:0] pr_other_vc,
    output wire pr_pop,
    output wire pr_adv,
    output wire [2:0] pr_fst_new,
    output wire [5:0] fr_add0,
    output wire [5:0] fr_add1,
    input wire [3:0] rq_class_ok,
    input wire rq_idx_ok_wr,
    input wire [35:0] rq_free,
    output wire rq_open_valid,
    output wire [1:0] rq_open_class,
    output wire rq_open_read,
    output wire [11:0] rq_abort_cls,
    output wire [15:0] rq_abort_rows,
    input wire [2:0] bq_free,
    input wire [1:0] bq_free_data,
    input wire bq_pend_read,
    input wire bq_pend,
    input wire [1:0] bq_pend_port,
    output wire pa_valid,
    output wire pa_opened,
    output wire [1:0] pa_open_slot,
    output wire pa_close,
    output wire [1:0] pa_close_slot,
    output wire [7:0] pa_data_old,
    output wire [7:0] pa_data_new,
    output wire [15:0] pa_tgt,
    output wire [1023:0] pa_row,
    output wire [31:0] pa_pos,
    output wire [1:0] pa_ln_valid,
    output wire pa_ln_new,
    output wire [1:0] pa_ln_slot,
    output wire [5:0] pa_ln_idx,
    output wire [9:0] pa_ln_base,
    output wire [9:0] pa_ln_limit,
    output wire [63:0] pa_mask_old,
    output wire [15:0] pa_mask_new,
    output wire pa_read,
    output wire [1:0] pa_class,
    output wire [1:0] pa_port,
    output wire [7:0] pa_weight,
    output wire [7:0] pa_die,
    output wire [39:0] pa_blk,
    output wire [3:0] pa_start,
    output wire [4:0] pa_end,
    output wire [4:0] pa_nmsg,
    output wire [303:0] pa_msgs,
    output wire pa_ins,
    output wire [3:0] pa_ins_at,
    output wire [18:0] pa_ins_msg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NVC = 4;
  localparam integer MSG_W = 19;
  localparam integer MAX_MSGS = 16;
  localparam integer NSLOT = 4;
  localparam integer TURN_CYCLES = 16;

  reg [1:0] pr_vc_q;
  reg [3:0] pr_mine_q;


  // ---------------------------------------------------------------------------
  // Parse messages
  // ---------------------------------------------------------------------------

  // Hold the message in progress
  reg [4:0] pr_rem_q;
  reg [1:0] pr_strb_left_q;
  reg pr_strb_idx_q;
  reg [4:0] pr_dpos_q;
  reg [3:0] pr_spos_q;
  reg [4:0] pr_len_q;
  reg pr_pool_q;
  reg pr_wr_q;
  reg [4:0] pr_total_q;
  reg [3:0] pr_turn_q;
  reg [1:0] pr_slot_q;
  reg pr_stall_q;
  reg pr_wait_data_q;

  // See the open bursts
  wire [NSLOT-1:0] bs_open;
  wire [2*NSLOT-1:0] bs_class;
  wire [NSLOT-1:0] bs_read;
  wire [NSLOT-1:0] bs_partial;
  wire [2*NSLOT-1:0] bs_port;
  wire [8*NSLOT-1:0] bs_die;
  wire [40*NSLOT-1:0] bs_blk;
  wire [5*NSLOT-1:0] bs_end;
  wire [5*NSLOT-1:0] bs_nmsg;
  wire [1:0] bs_victim;
  wire tc_valid;
  wire [1:0] tc_slot;

  // Read the head row
  wire pr_has_row = hd_valid;
  wire [1023:0] pr_row = hd_row;
  wire [2:0] pr_fst = hd_fst;
  wire [3:0] pr_end = hd_end;

  // Find another VC with rows
  reg pr_other;
  reg [1:0] pr_other_pick;
  integer o;
  always @* begin
    pr_other = 1'b0;
    pr_other_pick = pr_vc_q;
    for (o = NVC - 1; o >= 1; o = o - 1) begin
      if (vc_rows[pr_vc_q+o[1:0]]) begin
        pr_other = 1'b1;
        pr_other_pick = pr_vc_q + o[1:0];
      end
    end
  end

  // Switch VC at message boundaries
  wire pr_at_boundary = (pr_rem_q == 5'd0);
  wire pr_turn_over = (pr_turn_q == TURN_CYCLES[3:0] - 4'd1);
  wire pr_switch = pr_at_boundary && pr_other && (!pr_has_row || pr_stall_q);
  // Parse through a flush, since every result that leaves is gated by it or dropped by it
  wire pr_run = pr_has_row && !pr_switch;

  // ---------------------------------------------------------------------------
  // Decode every slot as a header
  // ---------------------------------------------------------------------------

  reg [7:0] hd_read;
  reg [7:0] hd_write;
  reg [7:0] hd_partial;
  reg [7:0] hd_ok;
  reg [7:0] hd_pool;
  reg [4:0] hd_len[0:7];
  reg [4:0] hd_ext[0:7];
  reg [1:0] hd_nstrb[0:7];
  reg [4:0] hd_total[0:7];
  reg [4:0] hd_next[0:7];
  reg [3:0] hd_spos[0:7];
  reg [4:0] hd_epos[0:7];
  reg [1:0] hd_port[0:7];
  reg [7:0] hd_weight[0:7];
  reg [7:0] hd_die[0:7];
  reg [39:0] hd_blk[0:7];
  reg [9:0] hd_tag[0:7];
  reg [15:0] hd_mask[0:7];
  // Leave the burst continuation and next position to the takes
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DEC_W-1:0] hd_slot_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [127:0] hd;
  integer k;
  integer b;
  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      hd = pr_row[128*k+:128];
      hd_slot_dec = hd_dec[DEC_W*k+:DEC_W];
      hd_next[k] = hd_slot_dec[4:0];
      hd_total[k] = hd_slot_dec[9:5];
      hd_epos[k] = hd_slot_dec[14:10];
      hd_read[k] = hd_slot_dec[15];
      hd_write[k] = hd_slot_dec[16];
      hd_partial[k] = hd_slot_dec[17];
      hd_ok[k] = hd_slot_dec[18];
      hd_len[k] = hd[TBL_H_LEN_LSB+:5];
      hd_ext[k] = hd_read[k] ? hd[TBL_H_RLEN_LSB+:5] : hd[TBL_H_LEN_LSB+:5];
      hd_nstrb[k] = hd[TBL_H_PARTIAL] ? ((hd_len[k] > 5'd8) ? 2'd2 : 2'd1) : 2'd0;
      hd_spos[k] = hd[TBL_H_ADDR_LSB+4+:4];
      hd_pool[k] = hd[TBL_H_POOL];
      hd_port[k] = hd[TBL_H_PORT_LSB+:2];
      hd_weight[k] = hd[TBL_H_WEIGHT_LSB+:8];
      hd_die[k] = hd[TBL_H_SRC_DIE_LSB+:8];
      hd_blk[k] = hd[TBL_H_ADDR_LSB+8+:40];
      hd_tag[k] = hd[TBL_H_TAG_LSB+:10];

      for (b = 0; b < 16; b = b + 1) begin
        hd_mask[k][b] = hd_write[k] && !hd_partial[k] && hd_ok[k] && (b >= hd_spos[k]) &&
            (b < hd_epos[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Take up to two headers per cycle
  // ---------------------------------------------------------------------------

  // Locate the headers from the head row alone. Only what leaves the parser is gated with
  // the VC switch, which keeps the search for another VC off the selections.
  wire [3:0] pa_avail = pr_end - {1'b0, pr_fst};
  wire [5:0] pa_p1 = {3'd0, pr_fst} + {1'b0, pr_rem_q};
  wire pa_h1 = pr_has_row && ({1'b0, pr_rem_q} < {2'd0, pa_avail});
  wire [2:0] pa_i1 = pa_p1[2:0];
  wire [5:0] pa_p2 = {1'b0, hd_next[pa_i1]};
  wire pa_h2 = pa_h1 && (pa_p2 < {2'd0, pr_end});
  wire [2:0] pa_i2 = pa_p2[2:0];
  wire [5:0] pa_p3 = {1'b0, hd_next[pa_i2]};

  // Count strobe slots still due
  wire [1:0] pa_cs = (pr_strb_left_q == 2'd0) ? 2'd0 :
      ((pr_strb_left_q == 2'd2) && (pa_avail == 4'd1)) ? 2'd1 : pr_strb_left_q;
  wire pa_cs_any = pr_has_row && (pa_cs != 2'd0);

  // Give each port a read open while its read queue has an entry for every read burst of the
  // port that is open or closing, and one more. Only the VC of a header that finds no room
  // waits, and a join needs no room.
  reg [3:0] pa_rd_room;
  reg [2:0] pa_rd_need;
  integer q;
  integer u;
  always @* begin
    for (q = 0; q < 4; q = q + 1) begin
      pa_rd_need = {2'd0, bq_pend && bq_pend_read && (bq_pend_port == q[1:0])};
      for (u = 0; u < NSLOT; u = u + 1) begin
        pa_rd_need = pa_rd_need + {2'd0, bs_open[u] && bs_read[u] && (bs_port[2*u+:2] == q[1:0])};
      end
      pa_rd_room[q] = (rq_free[9*q+:9] > {6'd0, pa_rd_need});
    end
  end

  // Check queue room behind a pending close
  wire pa_bq_rd = (bq_free > {2'd0, bq_pend});
  wire pa_bq_wr = pa_bq_rd && (bq_free_data > {1'b0, bq_pend && !bq_pend_read});
  wire pa_bq_wr_two = pa_bq_rd && ({1'b0, bq_free_data} > {2'd0, bq_pend && !bq_pend_read} + 3'd1);

  // Decide the takes for every slot the first header may sit in, and select those of the
  // first header's slot
  wire [15:0] tk_slot;
  wire pa_m1;
  wire pa_open1;
  wire pa_take1;
  wire pa_m2_old;
  wire pa_m2_new;
  wire pa_m2_other;
  wire pa_open2;
  wire pa_take2;
  wire pa_shut;
  wire pa_hit_pop;
  wire pa_hit_done;
  wire [5:0] pa_hit_e;
  wire [2:0] pa_hit_last;
  wire [4:0] pa_hit_rem;
  wire [1:0] pa_hit_strb_left;
  wire pa_hit_strb_idx;
  wire [4:0] pa_hit_dpos;
  wire [7:0] pa_hit_below;

  tbl_axi_in_decide #(
      .DEC_W(DEC_W)
  ) u_decide (
      .hd_row(pr_row),
      .hd_dec(hd_dec),
      .hd_end(pr_end),
      .bs_open(bs_open),
      .bs_mine(pr_mine_q),
      .bs_read(bs_read),
      .bs_partial(bs_partial),
      .bs_port(bs_port),
      .bs_die(bs_die),
      .bs_blk(bs_blk),
      .bs_end(bs_end),
      .bs_nmsg(bs_nmsg),
      .bs_victim(bs_victim),
      .tc_valid(tc_valid),
      .tc_slot(tc_slot),
      .room_rd(pa_rd_room),
      .room_wr(rq_class_ok[pr_vc_q] && rq_idx_ok_wr),
      .room_bq_rd(pa_bq_rd),
      .room_bq_wr(pa_bq_wr),
      .strb_due(pa_cs_any),
      .pa_h1(pa_h1),
      .pa_i1(pa_i1),
      .pa_slots(tk_slot),
      .pa_m1(pa_m1),
      .pa_open1(pa_open1),
      .pa_take1(pa_take1),
      .pa_m2_old(pa_m2_old),
      .pa_m2_new(pa_m2_new),
      .pa_m2_other(pa_m2_other),
      .pa_open2(pa_open2),
      .pa_take2(pa_take2),
      .pa_shut(pa_shut),
      .pa_hit_pop(pa_hit_pop),
      .pa_hit_done(pa_hit_done),
      .pa_hit_e(pa_hit_e),
      .pa_hit_last(pa_hit_last),
      .pa_hit_rem(pa_hit_rem),
      .pa_hit_strb_left(pa_hit_strb_left),
      .pa_hit_strb_idx(pa_hit_strb_idx),
      .pa_hit_dpos(pa_hit_dpos),
      .pa_hit_below(pa_hit_below)
  );

  wire [1:0] pa_s1 = tk_slot[2*pa_i1+:2];
  wire [1:0] pa_s2 = tk_slot[2*pa_i2+:2];

  // Take the whole window when no header starts in it
  wire [5:0] pa_e = pa_h1 ? pa_hit_e : {2'd0, pr_end};
  reg [7:0] pa_end_below;
  integer e;
  always @* begin
    for (e = 0; e < 8; e = e + 1) pa_end_below[e] = (e[3:0] < pr_end);
  end
  wire [7:0] pa_below = pa_h1 ? pa_hit_below : pa_end_below;
  wire pa_used = pr_run && (pa_e != {3'd0, pr_fst});
  wire pa_pop = pr_run && (!pa_h1 || pa_hit_pop);
  wire pa_done = !pr_run ? (pr_rem_q == 5'd0) :
      !pa_h1 ? (pr_rem_q == {1'b0, pa_avail}) : pa_hit_done;

  // Carry the open message forward
  reg [4:0] pa_rem;
  reg [1:0] pa_strb_left;
  reg pa_strb_idx;
  reg [4:0] pa_dpos;
  reg [3:0] pa_spos;
  reg [4:0] pa_len;
  reg pa_pool;
  reg pa_wr;
  reg [4:0] pa_total;
  reg [1:0] pa_slot;
  reg [2:0] pa_last;
  always @* begin
    pa_rem = pr_rem_q;
    pa_strb_left = pr_strb_left_q;
    pa_strb_idx = pr_strb_idx_q;
    pa_dpos = pr_dpos_q;
    pa_spos = pr_spos_q;
    pa_len = pr_len_q;
    pa_pool = pr_pool_q;
    pa_wr = pr_wr_q;
    pa_total = pr_total_q;
    pa_slot = pr_slot_q;
    pa_last = pa_i1;
    if (pr_run && !pa_h1) begin
      // Take the whole window
      pa_rem = pr_rem_q - {1'b0, pa_avail};
      pa_strb_left = pr_strb_left_q - pa_cs;
      pa_strb_idx = pr_strb_idx_q || (pa_cs != 2'd0);
      pa_dpos = pr_dpos_q + {1'b0, pa_avail} - {3'd0, pa_cs};
    end else if (pr_run) begin
      pa_last = pa_hit_last;
      if (pa_take1) begin
        pa_rem = pa_hit_rem;
        pa_strb_left = pa_hit_strb_left;
        pa_strb_idx = pa_hit_strb_idx;
        pa_dpos = pa_hit_dpos;
        pa_spos = hd_spos[pa_last];
        pa_len = hd_len[pa_last];
        pa_pool = hd_pool[pa_last];
        pa_wr = hd_write[pa_last];
        pa_total = hd_total[pa_last];
        pa_slot = tk_slot[2*pa_last+:2];
      end else begin
        pa_rem = 5'd0;
        pa_strb_left = 2'd0;
      end
    end
  end

  // Return slots of finished messages
  wire pa_end0 = pr_run && (pr_rem_q != 5'd0) && ({1'b0, pr_rem_q} <= {2'd0, pa_avail});
  wire pa_end1 = pr_run && pa_take1 && (pa_p2 <= {2'd0, pr_end});
  wire pa_end2 = pr_run && pa_take2 && (pa_p3 <= {2'd0, pr_end});
  assign fr_add0 = ((pa_end0 && !pr_pool_q) ? {1'b0, pr_total_q} : 6'd0) +
      ((pa_end1 && !hd_pool[pa_i1]) ? {1'b0, hd_total[pa_i1]} : 6'd0) +
      ((pa_end2 && !hd_pool[pa_i2]) ? {1'b0, hd_total[pa_i2]} : 6'd0);
  assign fr_add1 = ((pa_end0 && pr_pool_q) ? {1'b0, pr_total_q} : 6'd0) +
      ((pa_end1 && hd_pool[pa_i1]) ? {1'b0, hd_total[pa_i1]} : 6'd0) +
      ((pa_end2 && hd_pool[pa_i2]) ? {1'b0, hd_total[pa_i2]} : 6'd0);

  // ---------------------------------------------------------------------------
  // Update burst fields
  // ---------------------------------------------------------------------------

  wire [MSG_W-1:0] pa_msg1 = {hd_spos[pa_i1], hd_tag[pa_i1], hd_ext[pa_i1]};
  wire [MSG_W-1:0] pa_msg2 = {hd_spos[pa_i2], hd_tag[pa_i2], hd_ext[pa_i2]};

  // Append headers to the open bursts
  wire pa_app1 = pr_run && pa_take1 && pa_m1;
  wire pa_app2 = pr_run && pa_take2 && (pa_m2_old || pa_m2_other);
  // Start a new burst
  wire pa_open_any = pr_run && (pa_open1 || pa_open2);
  wire [2:0] pa_io = pa_open1 ? pa_i1 : pa_i2;
  wire [1:0] pa_os = tk_slot[2*pa_io+:2];
  reg [4:0] n_end;
  reg [4:0] n_nmsg;
  reg [MSG_W*MAX_MSGS-1:0] n_msgs;
  reg [15:0] n_mask;
  always @* begin
    n_msgs = {MSG_W * MAX_MSGS{1'b0}};
    n_msgs[0+:MSG_W] = pa_open1 ? pa_msg1 : pa_msg2;
    n_nmsg = 5'd1;
    n_end = hd_epos[pa_io];
    n_mask = hd_mask[pa_io];
    if (pa_take2 && pa_m2_new) begin
      n_msgs[MSG_W+:MSG_W] = pa_msg2;
      n_nmsg = 5'd2;
      n_end = hd_epos[pa_i2];
      n_mask = n_mask | hd_mask[pa_i2];
    end
  end

  // Close one burst per cycle, for a header or from the timer
  wire pa_close_any = ((pr_run && pa_shut) || tc_valid) && !lc_flush;
  // Pick the slot before the close is known. A header closes its own slot only when it
  // does not join, and the second header closes only behind a first one that joined.
  wire [1:0] pa_cs_slot = tc_valid ? tc_slot : pa_m1 ? pa_s2 : pa_s1;

  // ---------------------------------------------------------------------------
  // Steer slots to positions
  // ---------------------------------------------------------------------------

  wire [7:0] st_data_old;
  wire [7:0] st_data_new;
  wire [31:0] st_pos;
  wire [15:0] st_tgt;
  wire [1:0] st_ln_valid;
  wire st_ln_new;
  wire [1:0] st_ln_slot;
  wire [5:0] st_ln_idx;
  wire [9:0] st_ln_base;
  wire [9:0] st_ln_limit;

  // Add each slot's strobe limit ahead of the header selects. The sum then runs beside the
  // takes rather than after them, on the path from hd_row to pa_ln_limit.
  reg [4:0] hd_limit[0:7];
  integer l;
  always @* begin
    for (l = 0; l < 8; l = l + 1) hd_limit[l] = {1'b0, hd_spos[l]} + hd_len[l];
  end

  tbl_axi_in_steer u_steer (
      .pr_run     (pr_run),
      .pr_fst     (pr_fst),
      .pr_slot    (pr_slot_q),
      .pr_dpos    (pr_dpos_q),
      .pr_wr      (pr_wr_q),
      .pr_spos    (pr_spos_q),
      .pr_len     (pr_len_q),
      .pr_strb_idx(pr_strb_idx_q),
      .pa_below   (pa_below),
      .pa_cs      (pa_cs),
      .pa_cs_any  (pa_cs_any),
      .pa_h1      (pa_h1),
      .pa_p1      (pa_p1),
      .pa_take1   (pa_take1),
      .pa_m1      (pa_m1),
      .pa_s1      (pa_s1),
      .pa_nstrb1  (hd_nstrb[pa_i1]),
      .pa_spos1   (hd_spos[pa_i1]),
      .pa_limit1  (hd_limit[pa_i1]),
      .pa_write1  (hd_write[pa_i1]),
      .pa_partial1(hd_partial[pa_i1]),
      .pa_h2      (pa_h2),
      .pa_p2      (pa_p2),
      .pa_take2   (pa_take2),
      .pa_new2    (pa_m2_new || pa_open2),
      .pa_s2      (pa_s2),
      .pa_nstrb2  (hd_nstrb[pa_i2]),
      .pa_spos2   (hd_spos[pa_i2]),
      .pa_limit2  (hd_limit[pa_i2]),
      .pa_write2  (hd_write[pa_i2]),
      .pa_partial2(hd_partial[pa_i2]),
      .st_data_old(st_data_old),
      .st_data_new(st_data_new),
      .st_pos     (st_pos),
      .st_tgt     (st_tgt),
      .st_ln_valid(st_ln_valid),
      .st_ln_new  (st_ln_new),
      .st_ln_slot (st_ln_slot),
      .st_ln_idx  (st_ln_idx),
      .st_ln_base (st_ln_base),
      .st_ln_limit(st_ln_limit)
  );

  // ---------------------------------------------------------------------------
  // Update parser state
  // ---------------------------------------------------------------------------

  assign pr_vc = pr_vc_q;
  // Leave a VC with the pop of its last row, or at the end of its turn, from a cycle that
  // parses, so the next VC parses without a gap. The open burst keeps its class and is closed
  // by the next header that cannot join it.
  wire pr_early = pr_run && pa_done && pr_other && ((pr_pop && vc_last[pr_vc_q]) || pr_turn_over);
  assign pr_move = !lc_flush && (pr_switch || pr_early);
  assign pr_vc_next = pr_move ? pr_other_pick : pr_vc_q;
  assign pr_other_vc = pr_other_pick;
  assign pr_pop = pa_pop;
  assign pr_adv = !pr_pop && pa_used;
  assign pr_fst_new = pa_e[2:0];

  // Match the burst classes with the next VC. A burst opened now takes the current VC.
  reg [3:0] pr_mine_next;
  integer m;
  always @* begin
    for (m = 0; m < NSLOT; m = m + 1) begin
      if (pa_open_any && (pa_os == m[1:0])) pr_mine_next[m] = !pr_move;
      else if (pr_move) pr_mine_next[m] = (bs_class[2*m+:2] == pr_other_pick);
      else pr_mine_next[m] = (bs_class[2*m+:2] == pr_vc_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_vc_q <= 2'd0;
      pr_mine_q <= 4'd0;
      pr_rem_q <= 5'd0;
      pr_strb_left_q <= 2'd0;
      pr_strb_idx_q <= 1'b0;
      pr_dpos_q <= 5'd0;
      pr_spos_q <= 4'd0;
      pr_len_q <= 5'd0;
      pr_pool_q <= 1'b0;
      pr_wr_q <= 1'b0;
      pr_total_q <= 5'd0;
      pr_slot_q <= 2'd0;
      pr_turn_q <= 4'd0;
      pr_stall_q <= 1'b0;
      pr_wait_data_q <= 1'b0;
    end else if (lc_flush) begin
      pr_rem_q <= 5'd0;
      pr_strb_left_q <= 2'd0;
      pr_turn_q <= 4'd0;
      pr_stall_q <= 1'b0;
      pr_wait_data_q <= 1'b0;
    end else begin
      pr_rem_q <= pa_rem;
      pr_strb_left_q <= pa_strb_left;
      pr_strb_idx_q <= pa_strb_idx;
      pr_dpos_q <= pa_dpos;
      pr_spos_q <= pa_spos;
      pr_len_q <= pa_len;
      pr_pool_q <= pa_pool;
      pr_wr_q <= pa_wr;
      pr_total_q <= pa_total;
      pr_slot_q <= pa_slot;
      pr_mine_q <= pr_mine_next;

      // Yield a stalled VC at once
      pr_stall_q <= pr_run && !pa_used;
      pr_wait_data_q <= pr_run && !pa_used && !pa_bq_wr;

      // Count turn cycles
      if (pr_move) begin
        pr_vc_q   <= pr_other_pick;
        pr_turn_q <= 4'd0;
      end else if (pr_run && !pr_turn_over) begin
        pr_turn_q <= pr_turn_q + 4'd1;
      end
    end
  end

  assign rq_open_valid = pa_open_any && !lc_flush;
  assign rq_open_class = pr_vc_q;
  assign rq_open_read = hd_read[pa_io];

  // Hand the parse to the image stage
  assign pa_valid = pr_run;
  assign pa_opened = pa_open_any;
  assign pa_open_slot = pa_os;
  assign pa_close = pa_close_any;
  assign pa_close_slot = pa_cs_slot;
  assign pa_data_old = st_data_old;
  assign pa_data_new = st_data_new;
  assign pa_tgt = st_tgt;
  assign pa_row = pr_row;
  assign pa_pos = st_pos;
  assign pa_ln_valid = pr_run ? st_ln_valid : 2'd0;
  assign pa_ln_new = st_ln_new;
  assign pa_ln_slot = st_ln_slot;
  assign pa_ln_idx = st_ln_idx;
  assign pa_ln_base = st_ln_base;
  assign pa_ln_limit = st_ln_limit;
  assign pa_mask_new = pa_open_any ? n_mask : 16'd0;
  assign pa_ins = pa_app1 && (pa_s1 == pa_cs_slot);
  assign pa_ins_msg = pa_msg1;

  // ---------------------------------------------------------------------------
  // Open bursts
  // ---------------------------------------------------------------------------

  tbl_axi_in_open u_open (
      .clk        (clk),
      .rst_n      (rst_n),
      .lc_flush   (lc_flush),
      .bs_open    (bs_open),
      .bs_class   (bs_class),
      .bs_read    (bs_read),
      .bs_partial (bs_partial),
      .bs_port    (bs_port),
      .bs_die     (bs_die),
      .bs_blk     (bs_blk),
      .bs_end     (bs_end),
      .bs_nmsg    (bs_nmsg),
      .bs_victim  (bs_victim),
      .tc_valid   (tc_valid),
      .tc_slot    (tc_slot),
      .busy_valid (pr_rem_q != 5'd0),
      .busy_slot  (pr_slot_q),
      .room_rd    (pa_bq_rd),
      .room_wr    (pa_bq_wr),
      .room_wr_two(pa_bq_wr_two),
      .data_wait  (pr_wait_data_q),
      .op_valid   (pa_open_any && !lc_flush),
      .op_slot    (pa_os),
      .op_class   (pr_vc_q),
      .op_read    (hd_read[pa_io]),
      .op_partial (hd_partial[pa_io]),
      .op_port    (hd_port[pa_io]),
      .op_weight  (hd_weight[pa_io]),
      .op_die     (hd_die[pa_io]),
      .op_blk     (hd_blk[pa_io]),
      .op_start   (hd_spos[pa_io]),
      .op_end     (n_end),
      .op_nmsg    (n_nmsg),
      .op_msgs    (n_msgs),
      .ap1_valid  (pa_app1),
      .ap1_slot   (pa_s1),
      .ap1_msg    (pa_msg1),
      .ap1_end    (hd_epos[pa_i1]),
      .ap1_mask   (hd_mask[pa_i1]),
      .ap2_valid  (pa_app2),
      .ap2_slot   (pa_s2),
      .ap2_msg    (pa_msg2),
      .ap2_end    (hd_epos[pa_i2]),
      .ap2_mask   (hd_mask[pa_i2]),
      .cl_valid   (pa_close_any),
      .cl_slot    (pa_cs_slot),
      .cl_mask_old(pa_mask_old),
      .cl_read    (pa_read),
      .cl_class   (pa_class),
      .cl_port    (pa_port),
      .cl_weight  (pa_weight),
      .cl_die     (pa_die),
      .cl_blk     (pa_blk),
      .cl_start   (pa_start),
      .cl_end     (pa_end),
      .cl_nmsg    (pa_nmsg),
      .cl_msgs    (pa_msgs),
      .cl_at      (pa_ins_at),
      .ab_cls     (rq_abort_cls),
      .ab_rows    (rq_abort_rows)
  );

endmodule
