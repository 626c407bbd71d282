// Inbound bridge header takes

module tbl_axi_in_take #(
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
    output reg [15:0] tk_slot,
    output reg [7:0] tk_m1,
    output reg [7:0] tk_open1,
    output reg [7:0] tk_close1,
    output reg [7:0] tk_take1,
    output reg [7:0] tk_m2_old,
    output reg [7:0] tk_m2_new,
    output reg [7:0] tk_m2_other,
    output reg [7:0] tk_open2,
    output reg [7:0] tk_close2,
    output reg [7:0] tk_take2,
    output reg [7:0] tk_pop,
    output reg [7:0] tk_done,
    output reg [47:0] tk_e,
    output reg [63:0] tk_below,
    output reg [23:0] tk_last,
    output reg [39:0] tk_rem,
    output reg [15:0] tk_strb_left,
    output reg [7:0] tk_strb_idx,
    output reg [39:0] tk_dpos
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NSLOT = 4;
  localparam integer MAX_MSGS = 16;

  // Look at the victim slot and the timer close from flops
  wire vi_open = bs_open[bs_victim];
  wire vi_read = bs_read[bs_victim];
  wire vi_tc = (tc_slot == bs_victim);
  wire vi_more = (bs_nmsg[5*bs_victim+:5] + 5'd1 != MAX_MSGS[4:0]);
  reg [NSLOT-1:0] tc_hot;
  reg [NSLOT-1:0] bs_more;
  integer b;
  always @* begin
    for (b = 0; b < NSLOT; b = b + 1) begin
      tc_hot[b]  = (tc_slot == b[1:0]);
      bs_more[b] = (bs_nmsg[5*b+:5] + 5'd1 != MAX_MSGS[4:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Decode every slot and look up its burst
  // ---------------------------------------------------------------------------

  reg [7:0] hd_skip;
  reg [7:0] hd_partial;
  reg [7:0] hd_cont;
  reg [7:0] hd_in_row;
  reg [7:0] hd_join;
  reg [7:0] hd_room;
  reg [7:0] hd_open;
  reg [7:0] hd_tc;
  reg [7:0] hd_bq;
  reg [7:0] hd_more;
  reg [7:0] hd_nx[0:7];
  reg [7:0] hd_same[0:7];
  reg [4:0] hd_next[0:7];
  reg [4:0] hd_total[0:7];
  reg [1:0] hd_nstrb[0:7];
  reg [3:0] hd_spos[0:7];
  // Leave the end position to the parser
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DEC_W-1:0] dec;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [127:0] hd;
  reg [4:0] len;
  reg [NSLOT-1:0] hit;
  reg [NSLOT-1:0] fit;
  reg any;
  integer k;
  integer j;
  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      hd = hd_row[128*k+:128];
      dec = hd_dec[DEC_W*k+:DEC_W];
      hd_next[k] = dec[4:0];
      hd_total[k] = dec[9:5];
      hd_skip[k] = !dec[15] && !dec[16];
      hd_partial[k] = dec[17];
      hd_cont[k] = dec[19];
      hd_nx[k] = dec[27:20];
      hd_in_row[k] = dec[28];
      len = hd[TBL_H_LEN_LSB+:5];
      hd_nstrb[k] = hd[TBL_H_PARTIAL] ? ((len > 5'd8) ? 2'd2 : 2'd1) : 2'd0;
      hd_spos[k] = hd[TBL_H_ADDR_LSB+4+:4];
      hd_room[k] = dec[15] ? room_rd[hd[TBL_H_PORT_LSB+:2]] : room_wr;

      // Compare with every open burst at once, and take the burst's fields by the one-hot hit
      for (b = 0; b < NSLOT; b = b + 1) begin
        hit[b] = bs_open[b] && bs_mine[b] && (bs_port[2*b+:2] == hd[TBL_H_PORT_LSB+:2]);
        fit[b] = hit[b] && !bs_partial[b] && (dec[15] == bs_read[b]) &&
            (hd[TBL_H_SRC_DIE_LSB+:8] == bs_die[8*b+:8]) &&
            (hd[TBL_H_ADDR_LSB+8+:40] == bs_blk[40*b+:40]) &&
            ({1'b0, hd[TBL_H_ADDR_LSB+4+:4]} == bs_end[5*b+:5]) &&
            (bs_nmsg[5*b+:5] != MAX_MSGS[4:0]);
      end
      any = |hit;
      tk_slot[2*k+:2] = hit[0] ? 2'd0 : hit[1] ? 2'd1 : hit[2] ? 2'd2 : hit[3] ? 2'd3 : bs_victim;
      hd_open[k] = any || vi_open;
      hd_tc[k] = tc_valid && ((|(hit & tc_hot)) || (!any && vi_tc));
      hd_bq[k] = ((|(hit & bs_read)) || (!any && vi_read)) ? room_bq_rd : room_bq_wr;
      hd_more[k] = (|(hit & bs_more)) || (!any && vi_more);
      hd_join[k] = (|fit) && !hd_skip[k] && dec[18] && !dec[17];
    end

    // Compare the bursts of every pair of slots
    for (k = 0; k < 8; k = k + 1) begin
      for (j = 0; j < 8; j = j + 1) hd_same[k][j] = (tk_slot[2*k+:2] == tk_slot[2*j+:2]);
    end
  end

  // ---------------------------------------------------------------------------
  // Decide the takes for every slot the first header may sit in
  // ---------------------------------------------------------------------------

  // The second header of each start slot is selected with the one-hot position of the
  // decode, which keeps the header positions off wide multiplexers.
  reg [7:0] nx;
  reg [4:0] p2;
  reg [4:0] p3;
  reg [4:0] total2;
  reg [1:0] nstrb2;
  reg [3:0] spos2;
  reg h2;
  reg h3;
  reg s2_same;
  reg s2_tc;
  reg s2_room;
  reg s2_open;
  reg s2_bq;
  reg s2_join;
  reg s2_skip;
  reg s2_partial;
  reg tc1;
  reg new1;
  reg can1;
  reg new2;
  reg shut2;
  reg ok2;
  reg [4:0] e1;
  reg [4:0] e2;
  reg [4:0] after1;
  reg [4:0] after2;
  reg [4:0] sc1;
  reg [4:0] sc2;
  integer c;
  always @* begin
    for (c = 0; c < 8; c = c + 1) begin
      // Join or open with the first header
      tc1 = hd_tc[c];
      tk_m1[c] = hd_join[c] && !tc1;
      new1 = !hd_skip[c] && !tk_m1[c] && !(hd_partial[c] && strb_due);
      tk_close1[c] = new1 && hd_open[c] && hd_bq[c] && !tc_valid;
      can1 = new1 && (!hd_open[c] || tk_close1[c] || tc1);
      tk_open1[c] = can1 && hd_room[c];
      tk_take1[c] = hd_skip[c] || tk_m1[c] || tk_open1[c];

      // Select the second header
      nx = hd_nx[c];
      p2 = hd_next[c];
      h2 = hd_in_row[c];
      h3 = |(nx & hd_in_row);
      p3 = 5'd0;
      total2 = 5'd0;
      nstrb2 = 2'd0;
      spos2 = 4'd0;
      for (j = 0; j < 8; j = j + 1) begin
        p3 = p3 | ({5{nx[j]}} & hd_next[j]);
        total2 = total2 | ({5{nx[j]}} & hd_total[j]);
        nstrb2 = nstrb2 | ({2{nx[j]}} & hd_nstrb[j]);
        spos2 = spos2 | ({4{nx[j]}} & hd_spos[j]);
      end
      s2_same = |(nx & hd_same[c]);
      s2_tc = |(nx & hd_tc);
      s2_room = |(nx & hd_room);
      s2_open = |(nx & hd_open);
      s2_bq = |(nx & hd_bq);
      s2_join = |(nx & hd_join);
      s2_skip = |(nx & hd_skip);
      s2_partial = |(nx & hd_partial);

      // Join or open with the second header, in the first header's slot or in another one.
      // A second header opens only behind a first one that joined, so the room of the
      // first header is applied last.
      tk_m2_old[c] = tk_m1[c] && hd_cont[c] && hd_more[c];
      tk_m2_new[c] = tk_open1[c] && hd_cont[c];
      tk_m2_other[c] = !s2_same && s2_join && !s2_tc;
      new2 = h2 && tk_m1[c] && !s2_skip && !(tk_m2_old[c] || tk_m2_other[c]) &&
          !(s2_partial && strb_due);
      shut2 = s2_same || s2_open;
      ok2 = s2_same ? hd_bq[c] : s2_bq;
      tk_close2[c] = new2 && shut2 && ok2 && !tc_valid;
      tk_open2[c] = new2 && (!shut2 || tk_close2[c] || (s2_tc && !s2_same)) && s2_room;
      tk_take2[c] = (h2 && tk_m1[c] && (tk_m2_old[c] || tk_m2_other[c] || tk_open2[c])) ||
          (h2 && can1 && (hd_cont[c] || tk_m2_other[c]) && hd_room[c]);

      // Find the end of the slots taken, whether the row is used up and whether the last
      // message taken ends in it
      e1 = h2 ? p2 : {1'b0, hd_end};
      e2 = h3 ? p3 : {1'b0, hd_end};
      if (!tk_take1[c]) tk_e[6*c+:6] = c[5:0];
      else if (tk_take2[c]) tk_e[6*c+:6] = {1'b0, e2};
      else tk_e[6*c+:6] = {1'b0, e1};

      // Mark the slots before that end
      for (j = 0; j < 8; j = j + 1) begin
        if (!tk_take1[c]) tk_below[8*c+j] = (j < c);
        else if (tk_take2[c]) tk_below[8*c+j] = (j[4:0] < e2);
        else tk_below[8*c+j] = (j[4:0] < e1);
      end
      tk_pop[c] = tk_take1[c] && (!h2 || (tk_take2[c] && !h3));
      tk_done[c] = !tk_take1[c] || (tk_take2[c] ? (p3 == e2) : (p2 == e1));

      // Carry the last message taken, worked out for one and for two headers taken
      after1 = e1 - c[4:0] - 5'd1;
      after2 = e2 - p2 - 5'd1;
      sc1 = (after1 < {3'd0, hd_nstrb[c]}) ? after1 : {3'd0, hd_nstrb[c]};
      sc2 = (after2 < {3'd0, nstrb2}) ? after2 : {3'd0, nstrb2};
      tk_last[3*c+:3] = tk_take2[c] ? p2[2:0] : c[2:0];
      if (tk_take2[c]) begin
        tk_rem[5*c+:5] = total2 - 5'd1 - after2;
        tk_strb_left[2*c+:2] = nstrb2 - sc2[1:0];
        tk_strb_idx[c] = (sc2 != 5'd0);
        tk_dpos[5*c+:5] = {1'b0, spos2} + after2 - sc2;
      end else begin
        tk_rem[5*c+:5] = hd_total[c] - 5'd1 - after1;
        tk_strb_left[2*c+:2] = hd_nstrb[c] - sc1[1:0];
        tk_strb_idx[c] = (sc1 != 5'd0);
        tk_dpos[5*c+:5] = {1'b0, hd_spos[c]} + after1 - sc1;
      end
    end
  end

endmodule
