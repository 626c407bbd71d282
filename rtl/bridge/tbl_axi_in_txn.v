// Inbound bridge transaction tracking

module tbl_axi_in_txn (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [35:0] cfg_class_limit,
    input wire rq_open_valid,
    input wire [1:0] rq_open_class,
    input wire rq_open_read,
    input wire [11:0] rq_abort_cls,
    input wire [15:0] rq_abort_rows,
    input wire rq_abort2_valid,
    input wire [1:0] rq_abort2_class,
    input wire rq_abort2_read,
    output wire [3:0] rq_class_ok,
    output wire rq_idx_ok_wr,
    input wire rd_want,
    input wire [1:0] rd_class,
    input wire rd_two,
    output wire [3:0] rd_class_ok,
    output wire rd_ok,
    input wire al_valid,
    input wire al_read,
    input wire al_two,
    input wire [1:0] al_class,
    output wire [7:0] fl_head0,
    output wire [7:0] fl_head1,
    output wire [1:0] fl_head_bank,
    output wire [1:0] fl_bank_after,
    input wire ap_valid,
    input wire [4:0] ap_list,
    input wire [7:0] ap_txn,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [3:0] m_axi_rid,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    input wire [3:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    output wire sw_valid,
    output wire [7:0] sw_idx,
    output wire [31:0] ls_ready,
    output wire [31:0] ls_ready2,
    output wire [63:0] ls_bank,
    input wire tk_valid,
    input wire [4:0] tk_list,
    output wire [7:0] tk_txn,
    output wire tk_stale,
    output wire [3:0] tk_resp,
    output wire [7:0] tk_sec,
    input wire rt_valid,
    input wire [1:0] rt_class,
    input wire [7:0] rt_idx0,
    input wire [7:0] rt_idx1,
    input wire rt_two,
    input wire it_req,
    output wire it_grant,
    input wire [1:0] it_class,
    input wire [7:0] it_idx0,
    input wire [7:0] it_idx1,
    input wire it_two
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NTXN = 256;
  localparam integer NLIST = 32;

  reg tx_ready_q;

  // ---------------------------------------------------------------------------
  // Count free indices and classes
  // ---------------------------------------------------------------------------

  reg [7:0] fl_mem_q[0:NTXN-1];
  reg [7:0] fl_rd_q;
  reg [7:0] fl_wr_q;
  reg [8:0] fl_cnt_q;
  reg [8:0] fl_resv_q;
  reg [8:0] cl_cnt_q[0:3];
  reg [8:0] cl_row_q[0:3];

  // Retire, response side first
  wire rt_any = rt_valid || it_req;
  wire [1:0] rt_cls = rt_valid ? rt_class : it_class;
  wire [7:0] rt_i0 = rt_valid ? rt_idx0 : it_idx0;
  wire [7:0] rt_i1 = rt_valid ? rt_idx1 : it_idx1;
  wire rt_2 = rt_valid ? rt_two : it_two;
  assign it_grant = it_req && !rt_valid;

  // Register each write open, and count it against the limits until it reaches the counters.
  // Reads reserve nothing until the read queues issue them.
  reg op_valid_q;
  reg [1:0] op_class_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_class_q <= 2'd0;
    end else begin
      op_valid_q <= rq_open_valid && !rq_open_read;
      op_class_q <= rq_open_class;
    end
  end

  wire [8:0] fl_avail = fl_cnt_q - fl_resv_q;
  wire [1:0] op_resv = {1'b0, op_valid_q};

  // Count a wanted read against the write opens of this cycle, so both may go ahead
  wire [1:0] rd_need = rd_want ? 2'd2 : 2'd0;
  wire [1:0] rd_rows = rd_two ? 2'd2 : 2'd1;
  assign rq_idx_ok_wr = (fl_avail > {7'd0, op_resv} + {7'd0, rd_need});
  assign fl_head0 = fl_mem_q[fl_rd_q];
  assign fl_head1 = fl_mem_q[fl_rd_q+8'd1];

  // Register the limits, which change rarely
  reg [35:0] cfg_limit_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_limit_q <= 36'd0;
    else cfg_limit_q <= cfg_class_limit;
  end

  wire [3:0] rd_class_fit;
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_ok
      wire op_here = op_valid_q && (op_class_q == g[1:0]);
      wire rd_here = rd_want && (rd_class == g[1:0]);
      wire [9:0] cl_cnt_now = {1'b0, cl_cnt_q[g]} + {9'd0, op_here};
      wire [9:0] cl_row_now = {1'b0, cl_row_q[g]} + {9'd0, op_here};
      wire [9:0] cl_limit = {1'b0, cfg_limit_q[9*g+:9]};
      // Keep a quarter of the staging rows from any one class, so a class whose responses
      // stall leaves rows to the others whatever its limit
      assign rq_class_ok[g] = (cl_cnt_now + {9'd0, rd_here} < cl_limit) &&
          (cl_row_now + (rd_here ? 10'd2 : 10'd0) + 10'd1 <= TBL_IN_CLASS_ROWS[9:0]);
      assign rd_class_fit[g] = (cl_cnt_now < cl_limit) &&
          (cl_row_now + {8'd0, rd_rows} <= TBL_IN_CLASS_ROWS[9:0]);
      assign rd_class_ok[g] = (cl_cnt_now < cl_limit) &&
          (cl_row_now + 10'd2 <= TBL_IN_CLASS_ROWS[9:0]) && (fl_avail >= {7'd0, op_resv} + 9'd2);
    end
  endgenerate

  assign rd_ok = (fl_avail >= {7'd0, op_resv} + {7'd0, rd_rows}) && rd_class_fit[rd_class];

  wire [8:0] fl_take = al_valid ? (al_two ? 9'd2 : 9'd1) : 9'd0;
  wire [8:0] fl_give = rt_any ? (rt_2 ? 9'd2 : 9'd1) : 9'd0;
  wire [8:0] fl_resv_add = {7'd0, op_resv};
  wire ab2_write = rq_abort2_valid && !rq_abort2_read;
  wire [8:0] fl_resv_sub = {8'd0, al_valid && !al_read} +
      {5'd0, rq_abort_rows[3:0]} + {5'd0, rq_abort_rows[7:4]} + {5'd0, rq_abort_rows[11:8]} +
      {5'd0, rq_abort_rows[15:12]} + {8'd0, ab2_write};

  // Look up the banks of the next four free indices, returns included, ahead of the take
  reg [1:0] fl_bank_at[0:3];
  reg [7:0] fl_at;
  integer j;
  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      fl_at = fl_rd_q + j[7:0];
      fl_bank_at[j] = fl_mem_q[fl_at][1:0];
      if (rt_any && (fl_wr_q == fl_at)) fl_bank_at[j] = rt_i0[1:0];
      if (rt_any && rt_2 && (fl_wr_q + 8'd1 == fl_at)) fl_bank_at[j] = rt_i1[1:0];
    end
  end

  // Keep the bank of the next free index in a flop, since the descriptor read steers around it
  reg  [1:0] fl_bank_q;
  wire [1:0] fl_bank_next = fl_bank_at[fl_take[1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fl_bank_q <= 2'd0;
    else fl_bank_q <= fl_bank_next;
  end

  assign fl_head_bank = fl_bank_q;

  // Keep the bank of the index after the head as well, for the descriptor pick
  reg  [1:0] fl_bank_after_q;
  wire [1:0] fl_bank_after_next = fl_bank_at[fl_take[1:0]+2'd1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fl_bank_after_q <= 2'd1;
    else fl_bank_after_q <= fl_bank_after_next;
  end

  assign fl_bank_after = fl_bank_after_q;

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NTXN; i = i + 1) fl_mem_q[i] <= i[7:0];
      fl_rd_q   <= 8'd0;
      fl_wr_q   <= 8'd0;
      fl_cnt_q  <= 9'd256;
      fl_resv_q <= 9'd0;
      for (i = 0; i < 4; i = i + 1) cl_cnt_q[i] <= 9'd0;
      for (i = 0; i < 4; i = i + 1) cl_row_q[i] <= 9'd0;
    end else begin
      if (rt_any) begin
        fl_mem_q[fl_wr_q] <= rt_i0;
        if (rt_2) fl_mem_q[fl_wr_q+8'd1] <= rt_i1;
      end
      fl_wr_q   <= fl_wr_q + fl_give[7:0];
      fl_rd_q   <= fl_rd_q + fl_take[7:0];
      fl_cnt_q  <= fl_cnt_q + fl_give - fl_take;
      fl_resv_q <= fl_resv_q + fl_resv_add - fl_resv_sub;
      for (i = 0; i < 4; i = i + 1) begin
        cl_cnt_q[i] <= cl_cnt_q[i] + {8'd0, op_valid_q && (op_class_q == i[1:0])} +
            {8'd0, al_valid && al_read && (al_class == i[1:0])} -
            {6'd0, rq_abort_cls[3*i+:3]} -
            {8'd0, ab2_write && (rq_abort2_class == i[1:0])} -
            {8'd0, rt_any && (rt_cls == i[1:0])};
        cl_row_q[i] <= cl_row_q[i] + {8'd0, op_valid_q && (op_class_q == i[1:0])} +
            ((al_valid && (al_class == i[1:0])) ? fl_take : 9'd0) -
            {8'd0, al_valid && !al_read && (al_class == i[1:0])} -
            {5'd0, rq_abort_rows[4*i+:4]} -
            {8'd0, ab2_write && (rq_abort2_class == i[1:0])} -
            ((rt_any && (rt_cls == i[1:0])) ? fl_give : 9'd0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Track each transaction
  // ---------------------------------------------------------------------------

  reg [NTXN-1:0] tx_stale_q;
  reg [7:0] tx_sec_q[0:NTXN-1];
  // Keep a status per beat: the low half of the block in [1:0], the high half in [3:2]
  reg [3:0] tx_resp_q[0:NTXN-1];
  reg [7:0] tx_next_q[0:NTXN-1];

  // List transactions per direction and ID
  reg [7:0] ls_rsp_q[0:NLIST-1];
  reg [7:0] ls_cmp_q[0:NLIST-1];
  reg [7:0] ls_tail_q[0:NLIST-1];
  reg [8:0] ls_tot_q[0:NLIST-1];
  reg [8:0] ls_pend_q[0:NLIST-1];

  // Register the response channels, since the ID selects through two tables
  reg rc_rvalid_q;
  reg [3:0] rc_rid_q;
  reg [1:0] rc_rresp_q;
  reg rc_rlast_q;
  reg rc_bvalid_q;
  reg [3:0] rc_bid_q;
  reg [1:0] rc_bresp_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_rvalid_q <= 1'b0;
      rc_bvalid_q <= 1'b0;
    end else begin
      rc_rvalid_q <= m_axi_rvalid && tx_ready_q;
      rc_bvalid_q <= m_axi_bvalid && tx_ready_q;
    end
  end

  always @(posedge clk) begin
    rc_rid_q   <= m_axi_rid;
    rc_rresp_q <= m_axi_rresp;
    rc_rlast_q <= m_axi_rlast;
    rc_bid_q   <= m_axi_bid;
    rc_bresp_q <= m_axi_bresp;
  end

  // Match read data beats
  reg [15:0] rd_mid_q;
  reg sw_valid_q;
  reg [7:0] sw_idx_q;

  wire rd_fire = rc_rvalid_q;
  wire [4:0] rd_list = {1'b1, rc_rid_q};
  wire rd_known = (ls_pend_q[rd_list] != 9'd0);
  wire [7:0] rd_txn = ls_cmp_q[rd_list];
  wire rd_first = !rd_mid_q[rc_rid_q];
  wire rd_done = rd_fire && rd_known && rc_rlast_q;

  wire wr_fire = rc_bvalid_q;
  wire [4:0] wr_list = {1'b0, rc_bid_q};
  wire wr_known = (ls_pend_q[wr_list] != 9'd0);
  wire [7:0] wr_txn = ls_cmp_q[wr_list];
  wire wr_done = wr_fire && wr_known;

  wire [7:0] rd_txn_next = tx_next_q[rd_txn];
  wire [7:0] wr_txn_next = tx_next_q[wr_txn];
  wire [7:0] tk_head = ls_rsp_q[tk_list];
  wire [7:0] tk_head_next = tx_next_q[tk_head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ready_q <= 1'b0;
      tx_stale_q <= {NTXN{1'b0}};
      rd_mid_q   <= 16'd0;
      sw_valid_q <= 1'b0;
      sw_idx_q   <= 8'd0;
      for (i = 0; i < NLIST; i = i + 1) begin
        ls_rsp_q[i]  <= 8'd0;
        ls_cmp_q[i]  <= 8'd0;
        ls_tail_q[i] <= 8'd0;
        ls_tot_q[i]  <= 9'd0;
        ls_pend_q[i] <= 9'd0;
      end
    end else begin
      tx_ready_q <= 1'b1;

      // Mark everything before a flush stale
      if (lc_flush) begin
        tx_stale_q <= {NTXN{1'b1}};
      end else if (al_valid) begin
        tx_stale_q[fl_head0] <= 1'b0;
        if (al_two) tx_stale_q[fl_head1] <= 1'b0;
      end

      // Stage each read beat
      sw_valid_q <= rd_fire && rd_known;
      sw_idx_q   <= rd_first ? rd_txn : tx_sec_q[rd_txn];
      if (rd_fire && rd_known) rd_mid_q[rc_rid_q] <= !rc_rlast_q;

      // Update the lists
      for (i = 0; i < NLIST; i = i + 1) begin
        ls_tot_q[i] <= ls_tot_q[i] + {8'd0, ap_valid && (ap_list == i[4:0])} -
            {8'd0, tk_valid && (tk_list == i[4:0])};
        ls_pend_q[i] <= ls_pend_q[i] + {8'd0, ap_valid && (ap_list == i[4:0])} -
            {8'd0, rd_done && (rd_list == i[4:0])} - {8'd0, wr_done && (wr_list == i[4:0])};
        if (ap_valid && (ap_list == i[4:0])) ls_tail_q[i] <= ap_txn;

        if (rd_done && (rd_list == i[4:0])) begin
          ls_cmp_q[i] <= (ls_pend_q[i] == 9'd1) ? ap_txn : rd_txn_next;
        end else if (wr_done && (wr_list == i[4:0])) begin
          ls_cmp_q[i] <= (ls_pend_q[i] == 9'd1) ? ap_txn : wr_txn_next;
        end else if (ap_valid && (ap_list == i[4:0]) && (ls_pend_q[i] == 9'd0)) begin
          ls_cmp_q[i] <= ap_txn;
        end

        if (tk_valid && (tk_list == i[4:0])) begin
          ls_rsp_q[i] <= (ls_tot_q[i] == 9'd1) ? ap_txn : tk_head_next;
        end else if (ap_valid && (ap_list == i[4:0]) && (ls_tot_q[i] == 9'd0)) begin
          ls_rsp_q[i] <= ap_txn;
        end
      end
    end
  end

  // Write tables without reset
  always @(posedge clk) begin
    if (al_valid && al_two) tx_sec_q[fl_head0] <= fl_head1;
    if (ap_valid && (ls_tot_q[ap_list] != 9'd0)) tx_next_q[ls_tail_q[ap_list]] <= ap_txn;
    // Give the first beat's code to both halves, so a one-beat read covers either half
    if (rd_fire && rd_known && rd_first) tx_resp_q[rd_txn] <= {rc_rresp_q, rc_rresp_q};
    else if (rd_fire && rd_known) tx_resp_q[rd_txn][3:2] <= rc_rresp_q;
    if (wr_done) tx_resp_q[wr_txn] <= {rc_bresp_q, rc_bresp_q};
  end

  // Look up the taken transaction
  reg tk_stale_q;
  reg [3:0] tk_resp_q;
  reg [7:0] tk_sec_q;
  always @(posedge clk) begin
    tk_stale_q <= tx_stale_q[tk_head];
    tk_resp_q  <= tx_resp_q[tk_head];
    tk_sec_q   <= tx_sec_q[tk_head];
  end

  generate
    for (g = 0; g < NLIST; g = g + 1) begin : g_ready
      wire [8:0] ls_waiting = ls_tot_q[g] - ls_pend_q[g];
      assign ls_ready[g] = (ls_waiting != 9'd0);
      assign ls_ready2[g] = (ls_waiting > 9'd1);
      assign ls_bank[2*g+:2] = ls_rsp_q[g][1:0];
    end
  endgenerate

  assign tk_txn = tk_head;
  assign tk_stale = tk_stale_q;
  assign tk_resp = tk_resp_q;
  assign tk_sec = tk_sec_q;
  assign sw_valid = sw_valid_q;
  assign sw_idx = sw_idx_q;
  assign m_axi_rready = tx_ready_q;
  assign m_axi_bready = tx_ready_q;

endmodule
