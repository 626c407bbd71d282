// Inbound bridge take decisions

module tbl_axi_in_decide #(
    parameter integer DEC_W = 29
) (
    input wire [1023:0] hd_row,
    input wire [8*DEC_W-1:0] hd_dec,
    input wire [3:0] hd_end,
    input wire [3:0] bs_open,
    input wire [3:0] bs_mine,
    input wire [3:0] bs_read,
    input wire [3:0] bs_partial,
    input wire [7:0] bs_port,
    input wire [31:0] bs_die,
    input wire [159:0] bs_blk,
    input wire [19:0] bs_end,
    input wire [19:0] bs_nmsg,
    input wire [1:0] bs_victim,
    input wire tc_valid,
    input wire [1:0] tc_slot,
    input wire [3:0] room_rd,
    input wire room_wr,
    input wire room_bq_rd,
    input wire room_bq_wr,
    input wire strb_due,
    input wire pa_h1,
    input wire [2:0] pa_i1,
    output wire [15:0] pa_slots,
    output wire pa_m1,
    output wire pa_open1,
    output wire pa_take1,
    output wire pa_m2_old,
    output wire pa_m2_new,
    output wire pa_m2_other,
    output wire pa_open2,
    output wire pa_take2,
    output wire pa_shut,
    output wire pa_hit_pop,
    output wire pa_hit_done,
    output wire [5:0] pa_hit_e,
    output wire [2:0] pa_hit_last,
    output wire [4:0] pa_hit_rem,
    output wire [1:0] pa_hit_strb_left,
    output wire pa_hit_strb_idx,
    output wire [4:0] pa_hit_dpos,
    output wire [7:0] pa_hit_below
);

  // Decide the takes for every slot the first header may sit in, from flops, while the
  // position of the first header is added. The position then selects one of eight. The
  // decisions are made for both values of the write room, which comes late from the
  // transaction table, and the room chooses between them last.

  // Leave unread the second copy of the burst lookup, which does not depend on the room
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 31:0] tk_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 15:0] tk_m1;
  wire [ 15:0] tk_open1;
  wire [ 15:0] tk_close1;
  wire [ 15:0] tk_take1;
  wire [ 15:0] tk_m2_old;
  wire [ 15:0] tk_m2_new;
  wire [ 15:0] tk_m2_other;
  wire [ 15:0] tk_open2;
  wire [ 15:0] tk_close2;
  wire [ 15:0] tk_take2;
  wire [ 15:0] tk_pop;
  wire [ 15:0] tk_done;
  wire [ 95:0] tk_e;
  wire [127:0] tk_below;
  wire [ 47:0] tk_last;
  wire [ 79:0] tk_rem;
  wire [ 31:0] tk_strb_left;
  wire [ 15:0] tk_strb_idx;
  wire [ 79:0] tk_dpos;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_take
      tbl_axi_in_take #(
          .DEC_W(DEC_W)
      ) u_take (
          .hd_row      (hd_row),
          .hd_dec      (hd_dec),
          .hd_end      (hd_end),
          .bs_open     (bs_open),
          .bs_mine     (bs_mine),
          .bs_read     (bs_read),
          .bs_partial  (bs_partial),
          .bs_port     (bs_port),
          .bs_die      (bs_die),
          .bs_blk      (bs_blk),
          .bs_end      (bs_end),
          .bs_nmsg     (bs_nmsg),
          .bs_victim   (bs_victim),
          .tc_valid    (tc_valid),
          .tc_slot     (tc_slot),
          .room_rd     (room_rd),
          .room_wr     (g == 1),
          .room_bq_rd  (room_bq_rd),
          .room_bq_wr  (room_bq_wr),
          .strb_due    (strb_due),
          .tk_slot     (tk_slot[16*g+:16]),
          .tk_m1       (tk_m1[8*g+:8]),
          .tk_open1    (tk_open1[8*g+:8]),
          .tk_close1   (tk_close1[8*g+:8]),
          .tk_take1    (tk_take1[8*g+:8]),
          .tk_m2_old   (tk_m2_old[8*g+:8]),
          .tk_m2_new   (tk_m2_new[8*g+:8]),
          .tk_m2_other (tk_m2_other[8*g+:8]),
          .tk_open2    (tk_open2[8*g+:8]),
          .tk_close2   (tk_close2[8*g+:8]),
          .tk_take2    (tk_take2[8*g+:8]),
          .tk_pop      (tk_pop[8*g+:8]),
          .tk_done     (tk_done[8*g+:8]),
          .tk_e        (tk_e[48*g+:48]),
          .tk_below    (tk_below[64*g+:64]),
          .tk_last     (tk_last[24*g+:24]),
          .tk_rem      (tk_rem[40*g+:40]),
          .tk_strb_left(tk_strb_left[16*g+:16]),
          .tk_strb_idx (tk_strb_idx[8*g+:8]),
          .tk_dpos     (tk_dpos[40*g+:40])
      );
    end
  endgenerate

  // Select the decisions of the first header's slot with a one-hot position, so the late
  // decisions pass through an AND-OR rather than a multiplexer tree
  reg [7:0] pa_hot1;
  reg [40:0] pa_pick[0:1];
  integer h;
  integer r;
  always @* begin
    for (h = 0; h < 8; h = h + 1) pa_hot1[h] = pa_h1 && (pa_i1 == h[2:0]);
    for (r = 0; r < 2; r = r + 1) begin
      pa_pick[r] = 41'd0;
      for (h = 0; h < 8; h = h + 1) begin
        if (pa_hot1[h]) begin
          pa_pick[r] = pa_pick[r] | {
            tk_m1[8*r+h],
            tk_open1[8*r+h],
            tk_take1[8*r+h],
            tk_m2_old[8*r+h],
            tk_m2_new[8*r+h],
            tk_m2_other[8*r+h],
            tk_open2[8*r+h],
            tk_take2[8*r+h],
            tk_close1[8*r+h] || tk_close2[8*r+h],
            tk_pop[8*r+h],
            tk_done[8*r+h],
            tk_e[48*r+6*h+:6],
            tk_last[24*r+3*h+:3],
            tk_rem[40*r+5*h+:5],
            tk_strb_left[16*r+2*h+:2],
            tk_strb_idx[8*r+h],
            tk_dpos[40*r+5*h+:5],
            tk_below[64*r+8*h+:8]
          };
        end
      end
    end
  end

  wire [40:0] pa_pick_room = room_wr ? pa_pick[1] : pa_pick[0];
  assign pa_m1 = pa_pick_room[40];
  assign pa_open1 = pa_pick_room[39];
  assign pa_take1 = pa_pick_room[38];
  assign pa_m2_old = pa_pick_room[37];
  assign pa_m2_new = pa_pick_room[36];
  assign pa_m2_other = pa_pick_room[35];
  assign pa_open2 = pa_pick_room[34];
  assign pa_take2 = pa_pick_room[33];
  assign pa_shut = pa_pick_room[32];
  assign pa_hit_pop = pa_pick_room[31];
  assign pa_hit_done = pa_pick_room[30];
  assign pa_hit_e = pa_pick_room[29:24];
  assign pa_hit_last = pa_pick_room[23:21];
  assign pa_hit_rem = pa_pick_room[20:16];
  assign pa_hit_strb_left = pa_pick_room[15:14];
  assign pa_hit_strb_idx = pa_pick_room[13];
  assign pa_hit_dpos = pa_pick_room[12:8];
  assign pa_hit_below = pa_pick_room[7:0];

  assign pa_slots = tk_slot[15:0];

endmodule
