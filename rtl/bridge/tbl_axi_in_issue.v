// Inbound bridge HBM issue queue

module tbl_axi_in_issue (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire bq_valid,
    output wire [2:0] bq_free,
    output wire [1:0] bq_free_data,
    input wire bq_read,
    input wire [1:0] bq_class,
    input wire [1:0] bq_port,
    input wire [7:0] bq_die,
    input wire [39:0] bq_blk,
    input wire [3:0] bq_start,
    input wire [4:0] bq_end,
    input wire [4:0] bq_nmsg,
    input wire [303:0] bq_msgs,
    input wire [2047:0] bq_data,
    input wire [255:0] bq_strb,
    input wire is_want,
    input wire [1:0] is_port,
    input wire [1:0] is_class,
    input wire is_two,
    input wire [7:0] is_die,
    input wire [39:0] is_blk,
    input wire [3:0] is_start,
    input wire [4:0] is_nmsg,
    input wire [303:0] is_msgs,
    input wire is_ok,
    output wire is_take,
    input wire [7:0] fl_head0,
    input wire [7:0] fl_head1,
    output wire al_valid,
    output wire al_read,
    output wire al_two,
    output wire [1:0] al_class,
    output wire dw_valid,
    output wire [7:0] dw_idx,
    output wire [364:0] dw_data,
    output wire ap_valid,
    output wire [4:0] ap_list,
    output wire [7:0] ap_txn,
    output wire rt_req,
    input wire rt_grant,
    output wire [1:0] rt_class,
    output wire [7:0] rt_idx0,
    output wire [7:0] rt_idx1,
    output wire rt_two,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [3:0] m_axi_awid,
    output wire [47:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [1023:0] m_axi_wdata,
    output wire [127:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [3:0] m_axi_arid,
    output wire [47:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 4;
  localparam integer DATA_DEPTH = 2;
  localparam [2:0] BEAT_SIZE = 3'd7;

  // Count beats of the burst
  wire iq_wr_two = !bq_start[3] && (bq_end > 5'd8);
  wire iq_first_beat = bq_start[3];

  // Hold queued bursts
  reg iq_read_q[0:DEPTH-1];
  reg [3:0] iq_id_q[0:DEPTH-1];
  reg [47:0] iq_addr_q[0:DEPTH-1];
  reg iq_two_q[0:DEPTH-1];
  reg [7:0] iq_idx0_q[0:DEPTH-1];
  reg [7:0] iq_idx1_q[0:DEPTH-1];
  reg [DEPTH-1:0] iq_drop_q;
  reg [1:0] iq_rd_q;
  reg [1:0] iq_wr_q;
  reg [2:0] iq_cnt_q;
  reg iq_addr_done_q;
  reg iq_beat_q;
  reg iq_wdone_q;

  // Keep write data in a queue of its own, since reads carry none
  reg [2047:0] dq_data_q[0:DATA_DEPTH-1];
  reg [255:0] dq_strb_q[0:DATA_DEPTH-1];
  reg dq_rd_q;
  reg dq_wr_q;
  reg [1:0] dq_cnt_q;

  // Take writes as they close, and reads from the read queues in other cycles. A read leaves
  // room for the burst closing now and the one the parser may close in this cycle.
  wire iq_wr_push = bq_valid && !bq_read && (iq_cnt_q != DEPTH[2:0]) &&
      (dq_cnt_q != DATA_DEPTH[1:0]) && !lc_flush;
  wire iq_rd_room = ({1'b0, iq_cnt_q} + {3'd0, bq_valid} + 4'd2) <= DEPTH[3:0];
  assign is_take = is_want && is_ok && iq_rd_room && !(bq_valid && !bq_read) && !lc_flush;
  wire iq_push = iq_wr_push || is_take;

  // Select the pushed burst
  wire iq_two = is_take ? is_two : iq_wr_two;
  wire [1:0] iq_port = is_take ? is_port : bq_port;
  wire [1:0] iq_class = is_take ? is_class : bq_class;
  wire [7:0] iq_die = is_take ? is_die : bq_die;
  wire [39:0] iq_blk = is_take ? is_blk : bq_blk;
  wire [3:0] iq_start = is_take ? is_start : bq_start;
  wire [4:0] iq_nmsg = is_take ? is_nmsg : bq_nmsg;
  wire [303:0] iq_msgs = is_take ? is_msgs : bq_msgs;
  wire iq_has = (iq_cnt_q != 3'd0);
  wire iq_hd_read = iq_read_q[iq_rd_q];
  wire iq_hd_two = iq_two_q[iq_rd_q];
  wire iq_hd_drop = iq_drop_q[iq_rd_q];
  wire iq_live = iq_has && !iq_hd_drop;

  // Track head handshakes
  wire iq_aw_fire = m_axi_awvalid && m_axi_awready;
  wire iq_w_fire = m_axi_wvalid && m_axi_wready;
  wire iq_ar_fire = m_axi_arvalid && m_axi_arready;
  wire iq_w_last = iq_w_fire && (iq_beat_q == iq_hd_two);
  wire iq_aw_done = iq_addr_done_q || iq_aw_fire;

  wire iq_pop_write = iq_live && !iq_hd_read && iq_aw_done && (iq_w_last || iq_wdone_q);
  wire iq_pop_read = iq_live && iq_hd_read && iq_ar_fire;
  wire iq_pop_drop = iq_has && iq_hd_drop && rt_grant;
  wire iq_pop = iq_pop_write || iq_pop_read || iq_pop_drop;

  assign bq_free = DEPTH[2:0] - iq_cnt_q;
  assign bq_free_data = DATA_DEPTH[1:0] - dq_cnt_q;

  // Pop write data with its entry, also when the entry is dropped
  wire dq_push = iq_wr_push;
  wire dq_pop = iq_pop && !iq_hd_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_rd_q  <= 1'b0;
      dq_wr_q  <= 1'b0;
      dq_cnt_q <= 2'd0;
    end else begin
      if (dq_push) dq_wr_q <= !dq_wr_q;
      if (dq_pop) dq_rd_q <= !dq_rd_q;
      dq_cnt_q <= dq_cnt_q + {1'b0, dq_push} - {1'b0, dq_pop};
    end
  end

  always @(posedge clk) begin
    if (dq_push) begin
      dq_data_q[dq_wr_q] <= iq_wr_two ? bq_data :
          {bq_data[2047:1024], iq_first_beat ? bq_data[2047:1024] : bq_data[1023:0]};
      dq_strb_q[dq_wr_q] <= iq_wr_two ? bq_strb :
          {bq_strb[255:128], iq_first_beat ? bq_strb[255:128] : bq_strb[127:0]};
    end
  end

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_rd_q <= 2'd0;
      iq_wr_q <= 2'd0;
      iq_cnt_q <= 3'd0;
      iq_addr_done_q <= 1'b0;
      iq_beat_q <= 1'b0;
      iq_wdone_q <= 1'b0;
      iq_drop_q <= {DEPTH{1'b0}};
    end else begin
      if (iq_push) iq_wr_q <= iq_wr_q + 2'd1;
      if (iq_pop) iq_rd_q <= iq_rd_q + 2'd1;
      iq_cnt_q <= iq_cnt_q + {2'd0, iq_push} - {2'd0, iq_pop};

      // Advance the head entry
      if (iq_pop) begin
        iq_addr_done_q <= 1'b0;
        iq_beat_q <= 1'b0;
        iq_wdone_q <= 1'b0;
      end else begin
        if (iq_aw_fire || iq_ar_fire) iq_addr_done_q <= 1'b1;
        if (iq_w_fire) iq_beat_q <= 1'b1;
        if (iq_w_last) iq_wdone_q <= 1'b1;
      end

      // Drop entries behind the head on a flush, since the head's valid may already be up
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (lc_flush) begin
          if ((i[1:0] != iq_rd_q) || !iq_live) iq_drop_q[i] <= 1'b1;
        end else if (iq_push && (iq_wr_q == i[1:0])) begin
          iq_drop_q[i] <= 1'b0;
        end
      end
    end
  end

  // Store entry payload
  always @(posedge clk) begin
    if (iq_push) begin
      iq_read_q[iq_wr_q] <= is_take;
      iq_id_q[iq_wr_q]   <= {iq_port, iq_class};
      iq_addr_q[iq_wr_q] <= {iq_blk, iq_start, 4'd0};
      iq_two_q[iq_wr_q]  <= iq_two;
      iq_idx0_q[iq_wr_q] <= fl_head0;
      iq_idx1_q[iq_wr_q] <= fl_head1;
    end
  end

  // Allocate and describe at push
  assign al_valid = iq_push;
  assign al_read = is_take;
  assign al_two = is_take && is_two;
  assign al_class = iq_class;
  assign dw_valid = iq_push;
  assign dw_idx = fl_head0;
  assign dw_data = {is_take, iq_port, iq_die, iq_blk, iq_start, iq_nmsg, iq_two, iq_msgs};

  // Append at the address handshake
  assign ap_valid = iq_aw_fire || iq_ar_fire;
  assign ap_list = {iq_hd_read, iq_id_q[iq_rd_q][3:2], iq_id_q[iq_rd_q][1:0]};
  assign ap_txn = iq_idx0_q[iq_rd_q];

  // Retire dropped entries
  assign rt_req = iq_has && iq_hd_drop;
  assign rt_class = iq_id_q[iq_rd_q][1:0];
  assign rt_idx0 = iq_idx0_q[iq_rd_q];
  assign rt_idx1 = iq_idx1_q[iq_rd_q];
  assign rt_two = iq_hd_read && iq_hd_two;

  // Drive HBM request channels
  assign m_axi_awvalid = iq_live && !iq_hd_read && !iq_addr_done_q;
  assign m_axi_awid = iq_id_q[iq_rd_q];
  assign m_axi_awaddr = iq_addr_q[iq_rd_q];
  assign m_axi_awlen = {7'd0, iq_hd_two};
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = TBL_BURST_INCR;

  assign m_axi_wvalid = iq_live && !iq_hd_read && !iq_wdone_q;
  assign m_axi_wdata = dq_data_q[dq_rd_q][1024*iq_beat_q+:1024];
  assign m_axi_wstrb = dq_strb_q[dq_rd_q][128*iq_beat_q+:128];
  assign m_axi_wlast = (iq_beat_q == iq_hd_two);

  assign m_axi_arvalid = iq_live && iq_hd_read && !iq_addr_done_q;
  assign m_axi_arid = iq_id_q[iq_rd_q];
  assign m_axi_araddr = iq_addr_q[iq_rd_q];
  assign m_axi_arlen = {7'd0, iq_hd_two};
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = TBL_BURST_INCR;

endmodule
