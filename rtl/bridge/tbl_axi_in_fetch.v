// Inbound bridge receive buffer consumer

module tbl_axi_in_fetch #(
    parameter integer DEC_W = 29
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [3:0] rb_vc_avail,
    output wire cn_req_valid,
    output wire [2:0] cn_req_vc,
    input wire cn_req_ready,
    input wire rb_rsp_valid,
    input wire [2:0] rb_rsp_vc,
    input wire [1023:0] rb_rsp_row,
    input wire [2:0] rb_rsp_first,
    input wire [3:0] rb_rsp_count,
    output wire cn_free_valid,
    output wire [2:0] cn_free_vc,
    output wire cn_free_pool,
    output wire [4:0] cn_free_cnt,
    input wire [1:0] pr_vc,
    input wire [1:0] pr_vc_next,
    input wire pr_move,
    input wire [1:0] pr_other_vc,
    input wire pr_pop,
    input wire pr_adv,
    input wire [2:0] pr_fst_new,
    input wire [5:0] fr_add0,
    input wire [5:0] fr_add1,
    output wire [1023:0] hd_row,
    output wire [8*DEC_W-1:0] hd_dec,
    output wire [2:0] hd_fst,
    output wire [3:0] hd_end,
    output wire hd_valid,
    output wire [3:0] vc_rows,
    output wire [3:0] vc_last
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NVC = 4;
  localparam integer DEPTH = 4;

  // ---------------------------------------------------------------------------
  // Queue rows per request VC
  // ---------------------------------------------------------------------------

  // Keep landing rows in flops, since a row is written and read in one cycle
  reg [NVC*DEPTH*1024-1:0] rq_row_q;
  reg [8*DEC_W-1:0] rq_dec_q[0:NVC*DEPTH-1];
  reg [2:0] rq_fst_q[0:NVC*DEPTH-1];
  reg [3:0] rq_end_q[0:NVC*DEPTH-1];
  reg [1:0] rq_rd_q[0:NVC-1];
  reg [1:0] rq_wr_q[0:NVC-1];
  reg [2:0] rq_cnt_q[0:NVC-1];
  reg [3:0] rq_head_q;

  // Track requests in flight
  reg rq_s1_valid_q;
  reg [1:0] rq_s1_vc_q;
  reg rq_s2_valid_q;
  reg [1:0] rq_s2_vc_q;
  reg [1:0] rq_drop_q;
  reg rq_hold_q;
  reg [1:0] rq_hold_vc_q;
  reg [1:0] rq_rr_q;
  reg rq_run_q;

  // Count occupancy with rows in flight
  reg [2:0] rq_occ[0:NVC-1];
  reg [NVC-1:0] rq_want;
  integer v;
  always @* begin
    for (v = 0; v < NVC; v = v + 1) begin
      rq_occ[v] = rq_cnt_q[v] + {2'd0, rq_s1_valid_q && (rq_s1_vc_q == v[1:0])} +
          {2'd0, rq_s2_valid_q && (rq_s2_vc_q == v[1:0])};
      rq_want[v] = rq_run_q && rb_vc_avail[v] && (rq_occ[v] < DEPTH[2:0]) && !lc_flush;
    end
  end

  // Pick a VC, parsed one first
  reg [1:0] rq_pick;
  reg rq_pick_valid;
  integer r;
  always @* begin
    rq_pick = pr_vc;
    rq_pick_valid = rq_want[pr_vc];
    if (!rq_pick_valid) begin
      for (r = NVC - 1; r >= 0; r = r - 1) begin
        if (rq_want[(rq_rr_q+r[1:0]+2'd1)]) begin
          rq_pick = rq_rr_q + r[1:0] + 2'd1;
          rq_pick_valid = 1'b1;
        end
      end
    end
    if (rq_hold_q) begin
      rq_pick = rq_hold_vc_q;
      rq_pick_valid = !lc_flush;
    end
  end

  wire rq_accept = rq_pick_valid && cn_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_s1_valid_q <= 1'b0;
      rq_s1_vc_q <= 2'd0;
      rq_s2_valid_q <= 1'b0;
      rq_s2_vc_q <= 2'd0;
      rq_drop_q <= 2'd0;
      rq_hold_q <= 1'b0;
      rq_hold_vc_q <= 2'd0;
      rq_rr_q <= 2'd0;
      rq_run_q <= 1'b0;
    end else begin
      rq_run_q <= 1'b1;
      rq_s1_valid_q <= rq_accept;
      rq_s1_vc_q <= rq_pick;
      rq_s2_valid_q <= rq_s1_valid_q && !lc_flush;
      rq_s2_vc_q <= rq_s1_vc_q;
      rq_hold_q <= rq_pick_valid && !cn_req_ready;
      rq_hold_vc_q <= rq_pick;
      if (rq_accept) rq_rr_q <= rq_pick;
      // Drop rows requested before a flush
      if (lc_flush) rq_drop_q <= 2'd2;
      else if (rq_drop_q != 2'd0) rq_drop_q <= rq_drop_q - 2'd1;
    end
  end

  assign cn_req_valid = rq_pick_valid;
  assign cn_req_vc = {1'b0, rq_pick};

  wire rq_push = rb_rsp_valid && !rb_rsp_vc[2] && (rq_drop_q == 2'd0) && !lc_flush;
  wire [1:0] rq_push_vc = rb_rsp_vc[1:0];
  wire [3:0] ld_idx = {rq_push_vc, rq_wr_q[rq_push_vc]};
  wire [3:0] ld_end = {1'b0, rb_rsp_first} + rb_rsp_count;

  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < NVC; e = e + 1) begin
        rq_rd_q[e]  <= 2'd0;
        rq_wr_q[e]  <= 2'd0;
        rq_cnt_q[e] <= 3'd0;
      end
    end else if (lc_flush) begin
      for (e = 0; e < NVC; e = e + 1) begin
        rq_rd_q[e]  <= 2'd0;
        rq_wr_q[e]  <= 2'd0;
        rq_cnt_q[e] <= 3'd0;
      end
    end else begin
      for (e = 0; e < NVC; e = e + 1) begin
        if (rq_push && (rq_push_vc == e[1:0])) rq_wr_q[e] <= rq_wr_q[e] + 2'd1;
        if (pr_pop && (pr_vc == e[1:0])) rq_rd_q[e] <= rq_rd_q[e] + 2'd1;
        rq_cnt_q[e] <= rq_cnt_q[e] + {2'd0, rq_push && (rq_push_vc == e[1:0])} -
            {2'd0, pr_pop && (pr_vc == e[1:0])};
      end
    end
  end

  // Decode every slot as a header as the row lands, so the parser only selects
  reg [8*DEC_W-1:0] ld_dec;
  reg [127:0] ld_hdr;
  reg [7:0] ld_read;
  reg [7:0] ld_write;
  reg [7:0] ld_partial;
  reg [7:0] ld_ok;
  reg [4:0] ld_len;
  reg [4:0] ld_ext;
  reg [1:0] ld_nstrb;
  reg [4:0] ld_total[0:7];
  reg [4:0] ld_lenv[0:7];
  reg [4:0] ld_less[0:7];
  reg [4:0] ld_next[0:7];
  reg [4:0] ld_epos[0:7];
  reg [5:0] ld_epos_w;
  reg ld_cont;
  reg [7:0] ld_nx;
  reg [63:0] ld_join;
  integer k;
  integer j;
  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      ld_hdr = rb_rsp_row[128*k+:128];
      ld_read[k] = (ld_hdr[TBL_H_OP_LSB+:2] == TBL_OP_RD_REQ);
      ld_write[k] = (ld_hdr[TBL_H_OP_LSB+:2] == TBL_OP_WR_REQ);
      ld_partial[k] = ld_write[k] && ld_hdr[TBL_H_PARTIAL];
      ld_len = ld_hdr[TBL_H_LEN_LSB+:5];
      ld_ext = ld_read[k] ? ld_hdr[TBL_H_RLEN_LSB+:5] : ld_len;
      ld_nstrb = ld_hdr[TBL_H_PARTIAL] ? ((ld_len > 5'd8) ? 2'd2 : 2'd1) : 2'd0;
      ld_total[k] = 5'd1 + {3'd0, ld_nstrb} + ld_len;
      ld_lenv[k] = ld_len;
      ld_less[k] = 5'd1 + {3'd0, ld_nstrb};
      ld_next[k] = k[4:0] + ld_total[k];
      ld_epos_w = {2'd0, ld_hdr[TBL_H_ADDR_LSB+4+:4]} + {1'b0, ld_ext};
      ld_ok[k] = (ld_ext != 5'd0) && (ld_epos_w <= 6'd16);
      ld_epos[k] = ld_ok[k] ? ld_epos_w[4:0] : {1'b0, ld_hdr[TBL_H_ADDR_LSB+4+:4]} + 5'd1;
    end

    // Compare every later slot with each slot while the header positions are still being added
    for (k = 0; k < 8; k = k + 1) begin
      for (j = 0; j < 8; j = j + 1) begin
        ld_join[8*k+j] = (j > k) && ld_ok[j] && !ld_partial[k] && !ld_partial[j] &&
            (ld_read[j] || ld_write[j]) && (ld_read[j] == ld_read[k]) &&
            (rb_rsp_row[128*j+TBL_H_PORT_LSB+:2] == rb_rsp_row[128*k+TBL_H_PORT_LSB+:2]) &&
            (rb_rsp_row[128*j+TBL_H_SRC_DIE_LSB+:8] == rb_rsp_row[128*k+TBL_H_SRC_DIE_LSB+:8]) &&
            (rb_rsp_row[128*j+TBL_H_ADDR_LSB+8+:40] == rb_rsp_row[128*k+TBL_H_ADDR_LSB+8+:40]) &&
            ({1'b0, rb_rsp_row[128*j+TBL_H_ADDR_LSB+4+:4]} == ld_epos[k]);
      end
    end

    // Mark headers whose next header in the row continues the same burst, give the next
    // header's position one-hot and tell whether it lies in the row. The position is found
    // by comparing the length field with the distance, which keeps the length sum off it.
    for (k = 0; k < 8; k = k + 1) begin
      ld_cont = 1'b0;
      for (j = 0; j < 8; j = j + 1) begin
        ld_nx[j] = (j > k) && (ld_lenv[k] == j[4:0] - k[4:0] - ld_less[k]);
        ld_cont  = ld_cont || (ld_nx[j] && ld_join[8*k+j]);
      end
      ld_dec[DEC_W*k+:DEC_W] = {
        (ld_next[k] < {1'b0, ld_end}),
        ld_nx,
        ld_cont,
        ld_ok[k],
        ld_partial[k],
        ld_write[k],
        ld_read[k],
        ld_epos[k],
        ld_total[k],
        ld_next[k]
      };
    end
  end

  // Store rows, their decode and head positions
  always @(posedge clk) begin
    if (rq_push) begin
      rq_row_q[1024*{rq_push_vc, rq_wr_q[rq_push_vc]}+:1024] <= rb_rsp_row;
      rq_dec_q[{rq_push_vc, rq_wr_q[rq_push_vc]}] <= ld_dec;
      rq_fst_q[{rq_push_vc, rq_wr_q[rq_push_vc]}] <= rb_rsp_first;
      rq_end_q[{rq_push_vc, rq_wr_q[rq_push_vc]}] <= ld_end;
    end
    if (pr_adv) rq_fst_q[rq_head_q] <= pr_fst_new;
  end

  // ---------------------------------------------------------------------------
  // Return slots per VC and pool
  // ---------------------------------------------------------------------------

  reg [7:0] fr_acc_q[0:2*NVC-1];
  reg [2:0] fr_ptr_q;

  // Register the parser's returns a cycle before they are added. The sums take no reset or
  // flush, to keep the parse's path short, and their one-hot VC select is cleared instead.
  reg [5:0] fr_add0_q;
  reg [5:0] fr_add1_q;
  reg [NVC-1:0] fr_vc_q;
  always @(posedge clk) begin
    fr_add0_q <= fr_add0;
    fr_add1_q <= fr_add1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_vc_q <= {NVC{1'b0}};
    end else begin
      for (v = 0; v < NVC; v = v + 1) fr_vc_q[v] <= !lc_flush && (pr_vc == v[1:0]);
    end
  end

  reg fr_valid;
  reg [2:0] fr_idx;
  integer f;
  always @* begin
    fr_valid = 1'b0;
    fr_idx   = fr_ptr_q;
    for (f = 2 * NVC - 1; f >= 0; f = f - 1) begin
      if (fr_acc_q[fr_ptr_q+f[2:0]] != 8'd0) begin
        fr_valid = 1'b1;
        fr_idx   = fr_ptr_q + f[2:0];
      end
    end
  end

  wire [7:0] fr_sel = fr_acc_q[fr_idx];
  wire [4:0] fr_cnt = (fr_sel > 8'd31) ? 5'd31 : fr_sel[4:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < 2 * NVC; f = f + 1) fr_acc_q[f] <= 8'd0;
      fr_ptr_q <= 3'd0;
    end else if (lc_flush) begin
      for (f = 0; f < 2 * NVC; f = f + 1) fr_acc_q[f] <= 8'd0;
    end else begin
      for (f = 0; f < 2 * NVC; f = f + 1) begin
        fr_acc_q[f] <= fr_acc_q[f] - ((fr_valid && (fr_idx == f[2:0])) ? {3'd0, fr_cnt} : 8'd0) +
            (fr_vc_q[f[2:1]] ? (f[0] ? {2'd0, fr_add1_q} : {2'd0, fr_add0_q}) : 8'd0);
      end
      if (fr_valid) fr_ptr_q <= fr_idx + 3'd1;
    end
  end

  assign cn_free_valid = fr_valid && !lc_flush;
  assign cn_free_vc = {1'b0, fr_idx[2:1]};
  assign cn_free_pool = fr_idx[0];
  assign cn_free_cnt = fr_cnt;

  // Keep the index of the head row in step with the parser
  reg [1:0] rq_rd_next;
  always @* begin
    rq_rd_next = rq_rd_q[pr_vc_next];
    if (lc_flush) rq_rd_next = 2'd0;
    else if (pr_pop && (pr_vc == pr_vc_next)) rq_rd_next = rq_rd_next + 2'd1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rq_head_q <= 4'd0;
    else rq_head_q <= {pr_vc_next, rq_rd_next};
  end

  // Hold the head row in flops. The rows it may change to are selected from flops while the
  // parser runs, so the parse result only steers a three-way choice.
  reg [1023:0] hd_row_q;
  reg [8*DEC_W-1:0] hd_dec_q;
  reg [2:0] hd_fst_q;
  reg [3:0] hd_end_q;
  reg hd_valid_q;

  wire [1:0] cd_rd = rq_rd_q[pr_vc];
  wire [3:0] cd_near = hd_valid_q ? {pr_vc, cd_rd + 2'd1} : {pr_vc, cd_rd};
  wire [3:0] cd_other = {pr_other_vc, rq_rd_q[pr_other_vc]};
  // Load the head row without the flush, which only clears its valid bit. The parser moves
  // only to a VC other than its own.
  wire cd_move = pr_move;
  wire cd_pop = pr_pop;

  // Take a row that lands in this cycle straight from the buffer's response
  wire by_other = rq_push && (ld_idx == cd_other);
  wire by_near = rq_push && (ld_idx == cd_near);

  reg cd_valid;
  always @* begin
    if (lc_flush) cd_valid = 1'b0;
    else if (cd_move) cd_valid = (rq_cnt_q[pr_other_vc] != 3'd0) || by_other;
    else if (cd_pop) cd_valid = (rq_cnt_q[pr_vc] > 3'd1) || by_near;
    else cd_valid = (rq_cnt_q[pr_vc] != 3'd0) || by_near;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hd_valid_q <= 1'b0;
    else hd_valid_q <= cd_valid;
  end

  // Select each candidate from flops or the response ahead, so the late move and pop only
  // choose between two rows and enable the load
  wire [1023:0] cd_other_row = by_other ? rb_rsp_row : rq_row_q[1024*cd_other+:1024];
  wire [8*DEC_W-1:0] cd_other_dec = by_other ? ld_dec : rq_dec_q[cd_other];
  wire [2:0] cd_other_fst = by_other ? rb_rsp_first : rq_fst_q[cd_other];
  wire [3:0] cd_other_end = by_other ? ld_end : rq_end_q[cd_other];
  wire [1023:0] cd_near_row = by_near ? rb_rsp_row : rq_row_q[1024*cd_near+:1024];
  wire [8*DEC_W-1:0] cd_near_dec = by_near ? ld_dec : rq_dec_q[cd_near];
  wire [2:0] cd_near_fst = by_near ? rb_rsp_first : rq_fst_q[cd_near];
  wire [3:0] cd_near_end = by_near ? ld_end : rq_end_q[cd_near];
  wire cd_load = cd_move || cd_pop || !hd_valid_q;

  always @(posedge clk) begin
    if (cd_load) begin
      hd_row_q <= cd_move ? cd_other_row : cd_near_row;
      hd_dec_q <= cd_move ? cd_other_dec : cd_near_dec;
      hd_fst_q <= cd_move ? cd_other_fst : cd_near_fst;
      hd_end_q <= cd_move ? cd_other_end : cd_near_end;
    end else if (pr_adv) begin
      hd_fst_q <= pr_fst_new;
    end
  end

  assign hd_row   = hd_row_q;
  assign hd_dec   = hd_dec_q;
  assign hd_fst   = hd_fst_q;
  assign hd_end   = hd_end_q;
  assign hd_valid = hd_valid_q;

  genvar g;
  generate
    for (g = 0; g < NVC; g = g + 1) begin : g_rows
      assign vc_rows[g] = (rq_cnt_q[g] != 3'd0);
      assign vc_last[g] = (rq_cnt_q[g] == 3'd1) && !(rq_push && (rq_push_vc == g));
    end
  endgenerate

endmodule
