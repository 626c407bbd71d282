// Inbound bridge response builder

module tbl_axi_in_rsp (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [7:0] cfg_die_id,
    input wire dw_valid,
    input wire dw_pend,
    input wire [1:0] dw_bank,
    input wire [1:0] dw_bank_after,
    input wire [7:0] dw_idx,
    input wire [364:0] dw_data,
    input wire sw_valid,
    input wire [7:0] sw_idx,
    input wire [1023:0] m_axi_rdata,
    input wire [31:0] ls_ready,
    input wire [31:0] ls_ready2,
    input wire [63:0] ls_bank,
    output wire tk_valid,
    output wire [4:0] tk_list,
    input wire [7:0] tk_txn,
    input wire tk_stale,
    input wire [3:0] tk_resp,
    input wire [7:0] tk_sec,
    output wire rt_valid,
    output wire [1:0] rt_class,
    output wire [7:0] rt_idx0,
    output wire [7:0] rt_idx1,
    output wire rt_two,
    output wire [3:0] ib_src_valid,
    input wire [3:0] ib_src_ready,
    output wire [4095:0] ib_src_row,
    output wire [15:0] ib_src_nslots,
    output wire [31:0] ib_src_hdr,
    output wire [3:0] ib_src_eom
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NCLS = 4;
  localparam integer NBANK = 4;
  localparam integer NREQ = 2 * NCLS;
  localparam integer DESC_W = 365;

  // Lay out the descriptor
  localparam integer D_MSGS = 0;
  localparam integer D_TWO = 304;
  localparam integer D_NMSG = 305;
  localparam integer D_START = 310;
  localparam integer D_BLK = 314;
  localparam integer D_DIE = 354;
  localparam integer D_PORT = 362;
  localparam integer D_READ = 364;
  localparam integer MSG_W = 19;

  // Name emitter states
  localparam [1:0] EM_IDLE = 2'd0;
  localparam [1:0] EM_EMIT = 2'd1;
  localparam [1:0] EM_DONE = 2'd2;

  localparam integer PF_DEPTH = 4;
  localparam integer LQ_DEPTH = 2;
  localparam integer NIMG = 3;

  // ---------------------------------------------------------------------------
  // Load descriptors and stage read data
  // ---------------------------------------------------------------------------

  wire [DESC_W-1:0] ds_rdata;
  wire pk_valid_q;
  wire [1:0] pk_class;
  wire ld_pend_q;
  wire [1:0] ld_class_q;
  wire [7:0] ld_txn_q;
  wire ld_flush_q;
  wire [NCLS-1:0] pf_room;

  tbl_axi_in_rsp_desc u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .dw_valid     (dw_valid),
      .dw_pend      (dw_pend),
      .dw_bank      (dw_bank),
      .dw_bank_after(dw_bank_after),
      .dw_idx       (dw_idx),
      .dw_data      (dw_data),
      .ls_ready     (ls_ready),
      .ls_ready2    (ls_ready2),
      .ls_bank      (ls_bank),
      .pf_room      (pf_room),
      .tk_valid     (tk_valid),
      .tk_list      (tk_list),
      .tk_txn       (tk_txn),
      .pk_valid_q   (pk_valid_q),
      .pk_class     (pk_class),
      .ld_pend_q    (ld_pend_q),
      .ld_class_q   (ld_class_q),
      .ld_txn_q     (ld_txn_q),
      .ld_flush_q   (ld_flush_q),
      .ds_rdata     (ds_rdata)
  );

  // Each emitter asks for its first and second beat at once
  wire [NBANK*1024-1:0] sg_rdata;
  wire [NREQ-1:0] em_req;
  wire [2*NREQ-1:0] em_req_bank;
  wire [6*NREQ-1:0] em_req_row;
  wire [NREQ-1:0] em_gnt;

  tbl_axi_in_rsp_stage u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .sw_valid   (sw_valid),
      .sw_idx     (sw_idx),
      .m_axi_rdata(m_axi_rdata),
      .em_req     (em_req),
      .em_req_bank(em_req_bank),
      .em_req_row (em_req_row),
      .em_gnt     (em_gnt),
      .sg_rdata   (sg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Emit responses per class
  // ---------------------------------------------------------------------------

  wire [NCLS-1:0] rt_pend;
  wire [NCLS-1:0] rt_pend_next;
  wire [8*NCLS-1:0] rt_idx0_all;
  wire [8*NCLS-1:0] rt_idx1_all;
  wire [NCLS-1:0] rt_two_all;
  reg [1:0] rt_rr_q;

  // Pick the first class at or after the pointer with a transaction to retire
  function automatic [2:0] rt_pick;
    input [NCLS-1:0] pend;
    input [1:0] from;
    integer t;
    begin
      rt_pick = {1'b0, from};
      for (t = NCLS - 1; t >= 0; t = t - 1) begin
        if (pend[from+t[1:0]]) rt_pick = {1'b1, from + t[1:0]};
      end
    end
  endfunction

  // Retire one transaction per cycle
  wire rt_sel_valid;
  wire [1:0] rt_sel;
  assign {rt_sel_valid, rt_sel} = rt_pick(rt_pend, rt_rr_q);

  assign rt_valid = rt_sel_valid;
  assign rt_class = rt_sel;
  assign rt_idx0 = rt_idx0_all[8*rt_sel+:8];
  assign rt_idx1 = rt_idx1_all[8*rt_sel+:8];
  assign rt_two = rt_two_all[rt_sel];

  wire [1:0] rt_rr_next = rt_sel_valid ? rt_sel + 2'd1 : rt_rr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rt_rr_q <= 2'd0;
    else rt_rr_q <= rt_rr_next;
  end

  // Find the retire of the next cycle, for the rows built a cycle ahead
  wire rt_next_valid;
  wire [1:0] rt_next_sel;
  assign {rt_next_valid, rt_next_sel} = rt_pick(rt_pend_next, rt_rr_next);

  genvar gc;
  generate
    for (gc = 0; gc < NCLS; gc = gc + 1) begin : g_em
      // Queue descriptors read ahead of the next transaction
      reg [2:0] pf_cnt_q;
      reg [1:0] pf_rd_q;
      reg [1:0] pf_wr_q;
      reg [PF_DEPTH-1:0] pf_stale_q;
      reg [DESC_W-1:0] pf_desc_q[0:PF_DEPTH-1];
      reg [7:0] pf_txn_q[0:PF_DEPTH-1];
      reg [3:0] pf_resp_q[0:PF_DEPTH-1];
      reg [7:0] pf_sec_q[0:PF_DEPTH-1];

      // Hold the transaction whose beats are being read from staging
      reg nx_valid_q;
      reg [DESC_W-1:0] nx_desc_q;
      reg [7:0] nx_txn_q;
      reg nx_stale_q;
      reg [3:0] nx_resp_q;
      reg [7:0] nx_sec_q;
      reg [1:0] nx_need_q;

      // Track beats landing from staging a cycle after their grant
      reg [1:0] cp_valid_q;
      reg cp_hi_q;
      reg [1:0] cp_image_q;
      reg [1:0] cp_bank_q[0:1];

      // Hold transactions whose beats have been read, in order
      reg [1:0] lq_cnt_q;
      reg lq_rd_q;
      reg lq_wr_q;
      reg [LQ_DEPTH-1:0] lq_stale_q;
      reg [DESC_W-1:0] lq_desc_q[0:LQ_DEPTH-1];
      reg [7:0] lq_txn_q[0:LQ_DEPTH-1];
      reg [3:0] lq_resp_q[0:LQ_DEPTH-1];
      reg [7:0] lq_sec_q[0:LQ_DEPTH-1];
      reg [1:0] lq_image_q[0:LQ_DEPTH-1];

      // Hold the current transaction and the response it is sending
      reg [1:0] cu_state_q;
      reg [DESC_W-1:0] cu_desc_q;
      reg [7:0] cu_txn_q;
      reg [3:0] cu_resp_q;
      reg [7:0] cu_sec_q;
      reg [4:0] cu_left_q;
      reg [3:0] cu_pos_q;
      reg [4:0] cu_off_q;
      reg [1:0] cu_image_q;
      reg [1:0] wr_image_q;
      reg [4:0] gr_slots_q;
      reg rt_pend_q;
      reg rt_two_q;
      reg [7:0] rt_idx0_q;
      reg [7:0] rt_idx1_q;

      // Hold the row of this cycle and the emitter's decisions for it, built in the
      // cycle before from the next state
      reg em_valid_q;
      reg [1023:0] row_q;
      reg [7:0] row_hdr_q;
      reg [3:0] row_nslots_q;
      reg row_eom_q;
      reg cu_ends_q;
      reg em_ends_q;
      reg rd_next_q;
      reg nr_same_q;
      reg nr_ends_q;
      reg [3:0] nr_n_q;
      reg [3:0] nr_pos_q;
      reg [3:0] nr_pos_end_q;

      // Keep three images in a ring: one sent, one landed and one loading, so a
      // one-row transaction can leave every cycle
      reg [NIMG*2048-1:0] img_q;

      assign rt_pend[gc] = rt_pend_q;
      assign rt_two_all[gc] = rt_two_q;
      assign rt_idx0_all[8*gc+:8] = rt_idx0_q;
      assign rt_idx1_all[8*gc+:8] = rt_idx1_q;

      wire cu_read = cu_desc_q[D_READ];
      wire cu_two = cu_desc_q[D_TWO];

      // Read beats only while an image is free for them, counted from flops alone
      wire [1:0] im_used = {1'b0, cu_state_q != EM_IDLE} + lq_cnt_q;
      wire nx_room = (im_used != 2'd3) && (lq_cnt_q != LQ_DEPTH[1:0]);
      wire nx_two = nx_desc_q[D_TWO];
      wire ld_hi = !nx_two && nx_desc_q[D_START+3];
      assign em_req[2*gc] = nx_valid_q && !nx_stale_q && nx_need_q[0] && nx_room;
      assign em_req[2*gc+1] = nx_valid_q && !nx_stale_q && nx_need_q[1] && nx_room;
      assign em_req_bank[4*gc+:4] = {nx_sec_q[1:0], nx_txn_q[1:0]};
      assign em_req_row[12*gc+:12] = {nx_sec_q[7:2], nx_txn_q[7:2]};
      wire [1:0] nx_left = nx_need_q & ~em_gnt[2*gc+:2];
      wire nx_move = nx_valid_q && nx_room && (nx_stale_q || (nx_left == 2'd0));

      // The head of the landed queue is ready once its beats are in the image
      wire [DESC_W-1:0] lh_desc = lq_desc_q[lq_rd_q];
      wire [3:0] lh_resp = lq_resp_q[lq_rd_q];
      wire [1:0] lh_image = lq_image_q[lq_rd_q];

      // Let the last row go while the previous retire leaves this cycle
      wire em_valid = em_valid_q && !lc_flush;
      wire em_fire = em_valid && ib_src_ready[gc];
      // Take whether the class still waits to retire from a flop, set a cycle ahead from
      // the next retire pick, so the pick stays off the paths into the row flops
      reg rt_busy_q;
      wire em_stale_done = (cu_state_q == EM_DONE) && !rt_busy_q;
      wire em_done = (em_fire && em_ends_q) || em_stale_done;
      wire em_join = em_fire && rd_next_q && !nr_same_q;

      // Take the oldest landed transaction; its last beat lands in this cycle at the latest
      wire em_take_next = (lq_cnt_q != 2'd0) && ((cu_state_q == EM_IDLE) || em_done);

      assign ib_src_valid[gc] = em_valid;
      assign ib_src_row[1024*gc+:1024] = row_q;
      assign ib_src_hdr[8*gc+:8] = row_hdr_q;
      assign ib_src_nslots[4*gc+:4] = row_nslots_q;
      assign ib_src_eom[gc] = row_eom_q;

      // Take the die ID into a flop, which keeps it while a row waits for its source
      reg  [7:0] die_q;
      wire [7:0] die_next = (em_valid && !ib_src_ready[gc]) ? die_q : cfg_die_id;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) die_q <= 8'd0;
        else die_q <= die_next;
      end

      // Read ahead while the queue has room for every descriptor in flight
      wire pf_load = ld_pend_q && (ld_class_q == gc[1:0]);
      wire pf_take = pk_valid_q && (pk_class == gc[1:0]);
      assign pf_room[gc] = (pf_cnt_q + {2'd0, pf_load} + {2'd0, pf_take}) < PF_DEPTH[2:0];
      wire pf_move = (pf_cnt_q != 3'd0) && (!nx_valid_q || nx_move);
      wire [DESC_W-1:0] pf_desc = pf_desc_q[pf_rd_q];

      integer pe;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pf_cnt_q <= 3'd0;
          pf_rd_q <= 2'd0;
          pf_wr_q <= 2'd0;
          pf_stale_q <= {PF_DEPTH{1'b0}};
        end else begin
          pf_cnt_q <= pf_cnt_q + {2'd0, pf_load} - {2'd0, pf_move};
          if (pf_load) pf_wr_q <= pf_wr_q + 2'd1;
          if (pf_move) pf_rd_q <= pf_rd_q + 2'd1;
          for (pe = 0; pe < PF_DEPTH; pe = pe + 1) begin
            if (lc_flush) pf_stale_q[pe] <= 1'b1;
            else if (pf_load && (pf_wr_q == pe[1:0])) pf_stale_q[pe] <= tk_stale || ld_flush_q;
          end
        end
      end

      always @(posedge clk) begin
        if (pf_load) begin
          pf_desc_q[pf_wr_q] <= ds_rdata;
          pf_txn_q[pf_wr_q]  <= ld_txn_q;
          pf_resp_q[pf_wr_q] <= tk_resp;
          pf_sec_q[pf_wr_q]  <= tk_sec;
        end
      end

      // Move the queue head to the read stage
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nx_valid_q <= 1'b0;
          nx_stale_q <= 1'b0;
          nx_need_q  <= 2'd0;
          cp_valid_q <= 2'd0;
          wr_image_q <= 2'd0;
        end else begin
          cp_valid_q <= em_gnt[2*gc+:2];
          nx_need_q  <= nx_left;
          if (nx_move) wr_image_q <= (wr_image_q == NIMG[1:0] - 2'd1) ? 2'd0 : wr_image_q + 2'd1;
          if (pf_move) begin
            nx_valid_q <= 1'b1;
            nx_stale_q <= pf_stale_q[pf_rd_q] || lc_flush;
            nx_need_q  <= !pf_desc[D_READ] ? 2'b00 : pf_desc[D_TWO] ? 2'b11 : 2'b01;
          end else if (nx_move) begin
            nx_valid_q <= 1'b0;
          end
          if (lc_flush) nx_stale_q <= 1'b1;
        end
      end

      always @(posedge clk) begin
        cp_hi_q <= ld_hi;
        cp_image_q <= wr_image_q;
        cp_bank_q[0] <= nx_txn_q[1:0];
        cp_bank_q[1] <= nx_sec_q[1:0];
        if (pf_move) begin
          nx_desc_q <= pf_desc;
          nx_txn_q  <= pf_txn_q[pf_rd_q];
          nx_resp_q <= pf_resp_q[pf_rd_q];
          nx_sec_q  <= pf_sec_q[pf_rd_q];
        end
      end

      // Queue transactions whose beats are read
      integer qe;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lq_cnt_q   <= 2'd0;
          lq_rd_q    <= 1'b0;
          lq_wr_q    <= 1'b0;
          lq_stale_q <= {LQ_DEPTH{1'b0}};
        end else begin
          lq_cnt_q <= lq_cnt_q + {1'b0, nx_move} - {1'b0, em_take_next};
          if (nx_move) lq_wr_q <= !lq_wr_q;
          if (em_take_next) lq_rd_q <= !lq_rd_q;
          for (qe = 0; qe < LQ_DEPTH; qe = qe + 1) begin
            if (lc_flush) lq_stale_q[qe] <= 1'b1;
            else if (nx_move && (lq_wr_q == qe[0])) lq_stale_q[qe] <= nx_stale_q;
          end
        end
      end

      always @(posedge clk) begin
        if (nx_move) begin
          lq_desc_q[lq_wr_q]  <= nx_desc_q;
          lq_txn_q[lq_wr_q]   <= nx_txn_q;
          lq_resp_q[lq_wr_q]  <= nx_resp_q;
          lq_sec_q[lq_wr_q]   <= nx_sec_q;
          lq_image_q[lq_wr_q] <= wr_image_q;
        end
      end

      // Advance the current transaction
      reg [1:0] cu_state_next;
      reg [4:0] cu_left_next;
      reg [3:0] cu_pos_next;
      reg [4:0] cu_off_next;
      reg [1:0] cu_image_next;
      always @* begin
        cu_state_next = cu_state_q;
        cu_left_next  = cu_left_q;
        cu_pos_next   = cu_pos_q;
        cu_off_next   = cu_off_q;
        cu_image_next = cu_image_q;
        if (em_join) begin
          // Carry on with the response begun in the row just sent
          cu_left_next  = lh_desc[D_NMSG+:5] - {4'd0, nr_ends_q};
          cu_pos_next   = nr_ends_q ? nr_pos_end_q : nr_pos_q;
          cu_off_next   = nr_ends_q ? 5'd0 : {1'b0, nr_n_q};
          cu_image_next = lh_image;
          cu_state_next = EM_EMIT;
        end else if (em_take_next) begin
          cu_left_next  = lh_desc[D_NMSG+:5];
          cu_pos_next   = lh_desc[D_START+:4];
          cu_off_next   = 5'd0;
          cu_image_next = lh_image;
          cu_state_next = (lq_stale_q[lq_rd_q] || lc_flush) ? EM_DONE : EM_EMIT;
        end else if (em_done) begin
          cu_state_next = EM_IDLE;
        end else if (cu_state_q == EM_EMIT) begin
          if (lc_flush) begin
            cu_state_next = EM_DONE;
          end else if (em_fire && !cu_read) begin
            cu_left_next = cu_left_q - 5'd8;
          end else if (em_fire && !cu_ends_q) begin
            cu_off_next = cu_off_q + 5'd8;
          end else if (em_fire && rd_next_q && nr_ends_q) begin
            cu_left_next = cu_left_q - 5'd2;
            cu_pos_next  = nr_pos_end_q;
            cu_off_next  = 5'd0;
          end else if (em_fire) begin
            cu_left_next = cu_left_q - 5'd1;
            cu_pos_next  = nr_pos_q;
            cu_off_next  = rd_next_q ? {1'b0, nr_n_q} : 5'd0;
          end
        end
      end

      wire rt_pend_now = rt_pend_q && !(rt_sel_valid && (rt_sel == gc[1:0]));
      assign rt_pend_next[gc] = em_done || rt_pend_now;
      reg [4:0] gr_slots_next;
      always @* begin
        if (lc_flush) gr_slots_next = 5'd0;
        else if (em_fire) gr_slots_next = row_eom_q ? 5'd0 : gr_slots_q + 5'd8;
        else gr_slots_next = gr_slots_q;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cu_state_q <= EM_IDLE;
          cu_left_q  <= 5'd0;
          cu_pos_q   <= 4'd0;
          cu_off_q   <= 5'd0;
          cu_image_q <= 2'd0;
          gr_slots_q <= 5'd0;
          rt_pend_q  <= 1'b0;
          rt_two_q   <= 1'b0;
        end else begin
          cu_state_q <= cu_state_next;
          cu_left_q  <= cu_left_next;
          cu_pos_q   <= cu_pos_next;
          cu_off_q   <= cu_off_next;
          cu_image_q <= cu_image_next;
          gr_slots_q <= gr_slots_next;
          rt_pend_q  <= rt_pend_next[gc];
          if (em_done) rt_two_q <= cu_read && cu_two;
        end
      end

      // Shift the message list by the messages each row finishes
      wire cu_advance = em_fire && !em_done && (cu_state_q == EM_EMIT);
      wire [1:0] cu_step = !cu_read ? 2'd3 : !cu_ends_q ? 2'd0 : (rd_next_q && nr_ends_q) ? 2'd2 :
          2'd1;
      wire [D_TWO-1:0] cu_msgs = cu_desc_q[D_MSGS+:D_TWO];
      wire [D_TWO-1:0] lh_msgs = lh_desc[D_MSGS+:D_TWO];

      reg [DESC_W-1:0] cu_desc_next;
      always @* begin
        cu_desc_next = cu_desc_q;
        if (em_take_next) begin
          cu_desc_next = lh_desc;
          if (em_join && nr_ends_q) cu_desc_next[D_MSGS+:D_TWO] = lh_msgs >> MSG_W;
        end else if (cu_advance) begin
          case (cu_step)
            2'd1: cu_desc_next[D_MSGS+:D_TWO] = cu_msgs >> MSG_W;
            2'd2: cu_desc_next[D_MSGS+:D_TWO] = cu_msgs >> (2 * MSG_W);
            2'd3: cu_desc_next[D_MSGS+:D_TWO] = cu_msgs >> (8 * MSG_W);
            default: ;
          endcase
        end
      end
      wire [3:0] cu_resp_next = em_take_next ? lh_resp : cu_resp_q;

      always @(posedge clk) begin
        cu_desc_q <= cu_desc_next;
        cu_resp_q <= cu_resp_next;
        if (em_take_next) begin
          cu_txn_q <= lq_txn_q[lq_rd_q];
          cu_sec_q <= lq_sec_q[lq_rd_q];
        end
      end

      // Capture beats into the image of their transaction
      wire [1023:0] cap_a = sg_rdata[1024*cp_bank_q[0]+:1024];
      wire [1023:0] cap_b = sg_rdata[1024*cp_bank_q[1]+:1024];
      reg [NIMG*2048-1:0] img_next;
      integer ie;
      always @* begin
        img_next = img_q;
        for (ie = 0; ie < NIMG; ie = ie + 1) begin
          if (cp_image_q == ie[1:0]) begin
            if (cp_valid_q[0]) begin
              if (cp_hi_q) img_next[2048*ie+1024+:1024] = cap_a;
              else img_next[2048*ie+:1024] = cap_a;
            end
            if (cp_valid_q[1]) img_next[2048*ie+1024+:1024] = cap_b;
          end
        end
      end

      always @(posedge clk) begin
        img_q <= img_next;
      end

      // Take the next state for the row as if no flush came in this cycle. A flush
      // leaves the emitter idle or retiring in the next cycle, so that row is never
      // valid, and the flush input stays off the long paths into the row flops.
      wire ah_fire = em_valid_q && ib_src_ready[gc];
      wire ah_done = (ah_fire && em_ends_q) || em_stale_done;
      wire ah_take = (lq_cnt_q != 2'd0) && ((cu_state_q == EM_IDLE) || ah_done);
      wire ah_join = ah_fire && rd_next_q && !nr_same_q;
      wire ah_advance = ah_fire && !ah_done && (cu_state_q == EM_EMIT);
      wire ah_hold = em_valid_q && !ib_src_ready[gc];
      wire [7:0] ah_die = ah_hold ? die_q : cfg_die_id;
      wire [4:0] ah_gr_slots = !ah_fire ? gr_slots_q : row_eom_q ? 5'd0 : gr_slots_q + 5'd8;

      // Find the head of the landed queue. A transaction landing in this cycle is not
      // ready in the next, so only the entries already queued are looked at.
      wire ah_lq_rd = lq_rd_q ^ ah_take;
      wire [DESC_W-1:0] ah_lh_desc = lq_desc_q[ah_lq_rd];
      wire ah_lh_ready = (lq_cnt_q != {1'b0, ah_take}) && !lq_stale_q[ah_lq_rd] &&
          ah_lh_desc[D_READ];

      reg [4:0] ah_left;
      reg [3:0] ah_pos;
      reg [4:0] ah_off;
      reg [1:0] ah_image;
      always @* begin
        ah_left  = cu_left_q;
        ah_pos   = cu_pos_q;
        ah_off   = cu_off_q;
        ah_image = cu_image_q;
        if (ah_join) begin
          ah_left  = lh_desc[D_NMSG+:5] - {4'd0, nr_ends_q};
          ah_pos   = nr_ends_q ? nr_pos_end_q : nr_pos_q;
          ah_off   = nr_ends_q ? 5'd0 : {1'b0, nr_n_q};
          ah_image = lh_image;
        end else if (ah_take) begin
          ah_left  = lh_desc[D_NMSG+:5];
          ah_pos   = lh_desc[D_START+:4];
          ah_off   = 5'd0;
          ah_image = lh_image;
        end else if (!ah_done && (cu_state_q == EM_EMIT)) begin
          if (ah_fire && !cu_read) begin
            ah_left = cu_left_q - 5'd8;
          end else if (ah_fire && !cu_ends_q) begin
            ah_off = cu_off_q + 5'd8;
          end else if (ah_fire && rd_next_q && nr_ends_q) begin
            ah_left = cu_left_q - 5'd2;
            ah_pos  = nr_pos_end_q;
            ah_off  = 5'd0;
          end else if (ah_fire) begin
            ah_left = cu_left_q - 5'd1;
            ah_pos  = nr_pos_q;
            ah_off  = rd_next_q ? {1'b0, nr_n_q} : 5'd0;
          end
        end
      end

      reg [DESC_W-1:0] ah_desc;
      always @* begin
        ah_desc = cu_desc_q;
        if (ah_take) begin
          ah_desc = lh_desc;
          if (ah_join && nr_ends_q) ah_desc[D_MSGS+:D_TWO] = lh_msgs >> MSG_W;
        end else if (ah_advance) begin
          case (cu_step)
            2'd1: ah_desc[D_MSGS+:D_TWO] = cu_msgs >> MSG_W;
            2'd2: ah_desc[D_MSGS+:D_TWO] = cu_msgs >> (2 * MSG_W);
            2'd3: ah_desc[D_MSGS+:D_TWO] = cu_msgs >> (8 * MSG_W);
            default: ;
          endcase
        end
      end
      wire [3:0] ah_resp = ah_take ? lh_resp : cu_resp_q;

      // Build the row of the next cycle from the next state, so the row outputs leave
      // flops. They are known from the first cycle after reset in which a row is valid.
      wire rt_busy_next = rt_pend_next[gc] && !(rt_next_valid && (rt_next_sel == gc[1:0]));
      wire [1023:0] row_next;
      wire [7:0] row_hdr_next;
      wire [3:0] row_nslots_next;
      wire row_eom_next;
      wire cu_ends_next;
      wire em_ends_next;
      wire rd_next_next;
      wire nr_same_next;
      wire nr_ends_next;
      wire [3:0] nr_n_next;
      wire [3:0] nr_pos_next;
      wire [3:0] nr_pos_end_next;

      tbl_axi_in_rsp_row #(
          .CLS(gc[1:0])
      ) u_row (
          .cfg_die_id(ah_die),
          .img       (img_next),
          .cu_desc   (ah_desc),
          .cu_image  (ah_image),
          .cu_resp   (ah_resp),
          .cu_left   (ah_left),
          .cu_pos    (ah_pos),
          .cu_off    (ah_off),
          .gr_slots  (ah_gr_slots),
          .cu_keep   (ah_hold && !rd_next_q),
          .lh_ready  (ah_lh_ready),
          .lh_blk    (ah_lh_desc[D_BLK+:40]),
          .lh_die    (ah_lh_desc[D_DIE+:8]),
          .lh_port   (ah_lh_desc[D_PORT+:2]),
          .lh_nmsg   (ah_lh_desc[D_NMSG+:5]),
          .lh_msg    (ah_lh_desc[D_MSGS+:MSG_W]),
          .lh_image  (lq_image_q[ah_lq_rd]),
          .lh_resp   (lq_resp_q[ah_lq_rd]),
          .row       (row_next),
          .row_hdr   (row_hdr_next),
          .row_nslots(row_nslots_next),
          .row_eom   (row_eom_next),
          .cu_ends   (cu_ends_next),
          .em_ends   (em_ends_next),
          .rd_next   (rd_next_next),
          .nr_same   (nr_same_next),
          .nr_ends   (nr_ends_next),
          .nr_n      (nr_n_next),
          .nr_pos    (nr_pos_next),
          .nr_pos_end(nr_pos_end_next)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          em_valid_q <= 1'b0;
          rt_busy_q  <= 1'b0;
        end else begin
          em_valid_q <= (cu_state_next == EM_EMIT) && !(em_ends_next && rt_busy_next);
          rt_busy_q  <= rt_busy_next;
        end
      end

      always @(posedge clk) begin
        row_q        <= row_next;
        row_hdr_q    <= row_hdr_next;
        row_nslots_q <= row_nslots_next;
        row_eom_q    <= row_eom_next;
        cu_ends_q    <= cu_ends_next;
        em_ends_q    <= em_ends_next;
        rd_next_q    <= rd_next_next;
        nr_same_q    <= nr_same_next;
        nr_ends_q    <= nr_ends_next;
        nr_n_q       <= nr_n_next;
        nr_pos_q     <= nr_pos_next;
        nr_pos_end_q <= nr_pos_end_next;
      end

      always @(posedge clk) begin
        if (em_done) begin
          rt_idx0_q <= cu_txn_q;
          rt_idx1_q <= cu_sec_q;
        end
      end
    end
  endgenerate

endmodule
