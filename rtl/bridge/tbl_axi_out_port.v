// Outbound bridge AXI port

module tbl_axi_out_port #(
    parameter [1:0] PORT = 2'd0
) (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire [7:0] cfg_die_id,
    input wire [7:0] cfg_weight,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [5:0] s_axi_awid,
    input wire [47:0] s_axi_awaddr,
    input wire [7:0] s_axi_awlen,
    input wire [2:0] s_axi_awsize,
    input wire [1:0] s_axi_awburst,
    input wire [3:0] s_axi_awqos,
    input wire [7:0] s_axi_awuser,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    input wire [511:0] s_axi_wdata,
    input wire [63:0] s_axi_wstrb,
    // Beats are counted from AWLEN, so WLAST is only checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    output wire [5:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    input wire [5:0] s_axi_arid,
    input wire [47:0] s_axi_araddr,
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    input wire [3:0] s_axi_arqos,
    input wire [7:0] s_axi_aruser,
    output wire s_axi_rvalid,
    input wire s_axi_rready,
    output wire [5:0] s_axi_rid,
    output wire [511:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire [3:0] src_valid,
    input wire [3:0] src_ready,
    output wire [1023:0] src_row,
    output wire [3:0] src_nslots,
    output wire src_eom,
    input wire [3:0] rw_valid,
    input wire [31:0] rw_tag,
    input wire [2047:0] rw_data,
    input wire [7:0] rc_valid,
    input wire [63:0] rc_tag,
    input wire [15:0] rc_resp,
    input wire [7:0] wc_valid,
    input wire [79:0] wc_tag,
    input wire [15:0] wc_resp
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Read splitter
  wire pc_valid;
  wire pc_ready;
  wire pc_fixed;
  wire [5:0] pc_id;
  wire [1:0] pc_class;
  wire [7:0] pc_user;
  wire [47:0] pc_addr;
  wire [4:0] pc_rlen;
  wire [7:0] pc_beat_addr;
  wire [2:0] pc_size;
  wire [7:0] pc_beats_m1;
  wire pc_last;

  tbl_axi_out_rdreq u_rdreq (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arqos  (s_axi_arqos),
      .s_axi_aruser (s_axi_aruser),
      .pc_valid     (pc_valid),
      .pc_ready     (pc_ready),
      .pc_fixed     (pc_fixed),
      .pc_id        (pc_id),
      .pc_class     (pc_class),
      .pc_user      (pc_user),
      .pc_addr      (pc_addr),
      .pc_rlen      (pc_rlen),
      .pc_beat_addr (pc_beat_addr),
      .pc_size      (pc_size),
      .pc_beats_m1  (pc_beats_m1),
      .pc_last      (pc_last)
  );

  // Write splitter
  wire wr_sent;
  wire [1:0] wr_class;
  wire wt_drain_valid;
  wire [5:0] wt_drain_id;
  wire wp_valid;
  wire wp_pop;
  wire wp_nosend;
  wire [5:0] wp_id;
  wire [1:0] wp_class;
  wire [7:0] wp_user;
  wire [47:0] wp_addr;
  wire [4:0] wp_len;
  wire wp_last;
  wire wr_partial;
  wire [2047:0] wp_data;
  wire [255:0] wp_strb;

  tbl_axi_out_wrreq u_wrreq (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awqos  (s_axi_awqos),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .wp_valid     (wp_valid),
      .wp_pop       (wp_pop),
      .wp_nosend    (wp_nosend),
      .wp_id        (wp_id),
      .wp_class     (wp_class),
      .wp_user      (wp_user),
      .wp_addr      (wp_addr),
      .wp_len       (wp_len),
      .wp_last      (wp_last),
      .wp_partial   (wr_partial),
      .wp_data      (wp_data),
      .wp_strb      (wp_strb),
      .wp_sent      (wr_sent),
      .wp_sent_class(wr_class),
      .drain_valid  (wt_drain_valid),
      .drain_id     (wt_drain_id)
  );

  // Trackers
  wire rt_alloc_valid;
  wire [7:0] rt_alloc_tag;
  wire rt_full;
  wire wt_alloc_valid;
  wire [9:0] wt_alloc_tag;
  wire wt_full;

  tbl_axi_out_rtrk u_rtrk (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_flush       (lc_flush),
      .alloc_valid    (rt_alloc_valid),
      .alloc_fixed    (pc_fixed),
      .alloc_id       (pc_id),
      .alloc_beat_addr(pc_beat_addr),
      .alloc_size     (pc_size),
      .alloc_beats_m1 (pc_beats_m1),
      .alloc_last     (pc_last),
      .alloc_tag      (rt_alloc_tag),
      .alloc_full     (rt_full),
      .cpl_valid      (rc_valid),
      .cpl_tag        (rc_tag),
      .cpl_resp       (rc_resp),
      .rw_valid       (rw_valid),
      .rw_tag         (rw_tag),
      .rw_data        (rw_data),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast)
  );

  tbl_axi_out_wtrk u_wtrk (
      .clk         (clk),
      .rst_n       (rst_n),
      .lc_flush    (lc_flush),
      .alloc_valid (wt_alloc_valid),
      .alloc_fixed (wp_nosend),
      .alloc_id    (wp_id),
      .alloc_last  (wp_last),
      .alloc_tag   (wt_alloc_tag),
      .alloc_full  (wt_full),
      .cpl_valid   (wc_valid),
      .cpl_tag     (wc_tag),
      .cpl_resp    (wc_resp),
      .drain_valid (wt_drain_valid),
      .drain_id    (wt_drain_id),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid   (s_axi_bid),
      .s_axi_bresp (s_axi_bresp)
  );

  // Emitter state
  reg em_busy_q;
  reg em_lock_q;
  reg em_sel_q;
  reg [1:0] em_row_q;
  reg em_prefer_wr_q;
  reg [1:0] em_wr_class_q;

  // Choose a message; a presented one stays until taken
  wire rd_ok = pc_valid && !rt_full && (pc_fixed || lc_up);
  wire wr_ok = wp_valid && !wt_full && (wp_nosend || lc_up);
  wire held = em_busy_q || em_lock_q;
  wire sel_wr = held ? em_sel_q : (wr_ok && (!rd_ok || em_prefer_wr_q));
  wire sel_any = held || rd_ok || wr_ok;
  wire sel_nosend = !held && (sel_wr ? wp_nosend : pc_fixed);

  // Hold a write's class while it is presented, even if its ID drains meanwhile
  assign wr_class = held ? em_wr_class_q : wp_class;
  wire [1:0] sel_class = sel_wr ? wr_class : pc_class;
  wire [1:0] row_idx = em_busy_q ? em_row_q : 2'd0;

  // Write message layout
  wire [1:0] wr_nstrb = !wr_partial ? 2'd0 : ((wp_len > 5'd8) ? 2'd2 : 2'd1);
  wire [4:0] wr_total = 5'd1 + {3'd0, wr_nstrb} + wp_len;
  wire [1:0] wr_rows = (wr_total > 5'd16) ? 2'd3 : ((wr_total > 5'd8) ? 2'd2 : 2'd1);
  wire [1:0] wr_rows_m1 = wr_rows - 2'd1;
  wire [3:0] wr_tail = wr_total[3:0] - {wr_rows_m1[0], 3'd0};

  // Take the register fields of a header into flops, which keep them while a row waits
  reg [7:0] hdr_weight_q;
  reg [7:0] hdr_die_q;
  wire row_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_weight_q <= 8'd0;
      hdr_die_q <= 8'd0;
    end else if (!row_wait) begin
      hdr_weight_q <= cfg_weight;
      hdr_die_q <= cfg_die_id;
    end
  end

  // Headers
  wire [127:0] rd_hdr = {
    24'd0,
    hdr_weight_q,
    pc_addr,
    1'b0,
    pc_rlen,
    2'd0,
    pc_user,
    hdr_die_q,
    2'd0,
    rt_alloc_tag,
    PORT,
    1'b0,
    5'd0,
    1'b0,
    1'b0,
    pc_class,
    TBL_OP_RD_REQ
  };
  wire [127:0] wr_hdr = {
    32'd0,
    wp_addr,
    1'b0,
    5'd0,
    2'd0,
    wp_user,
    hdr_die_q,
    wt_alloc_tag,
    PORT,
    wr_partial,
    wp_len,
    1'b0,
    1'b0,
    wr_class,
    TBL_OP_WR_REQ
  };

  // Lay out header, strobe and data slots, then cut the current row
  reg [3071:0] wr_stream;
  always @(*) begin
    case (wr_nstrb)
      2'd0: wr_stream = {896'd0, wp_data, wr_hdr};
      2'd1: wr_stream = {768'd0, wp_data, wp_strb[127:0], wr_hdr};
      default: wr_stream = {640'd0, wp_data, wp_strb, wr_hdr};
    endcase
  end
  reg [1023:0] wr_row_raw;
  always @(*) begin
    case (row_idx)
      2'd0: wr_row_raw = wr_stream[1023:0];
      2'd1: wr_row_raw = wr_stream[2047:1024];
      default: wr_row_raw = wr_stream[3071:2048];
    endcase
  end
  wire wr_row_last = (row_idx == wr_rows_m1);
  wire [3:0] wr_nslots = wr_row_last ? wr_tail : 4'd8;
  reg [1023:0] wr_row;
  integer t;
  always @(*) begin
    for (t = 0; t < 8; t = t + 1) begin
      wr_row[128*t+:128] = (t < wr_nslots) ? wr_row_raw[128*t+:128] : 128'd0;
    end
  end

  // Drive the class's source
  wire row_valid = sel_any && !sel_nosend;
  wire row_last = sel_wr ? wr_row_last : 1'b1;
  wire row_ready = src_ready[sel_class];
  wire row_take = row_valid && row_ready;
  assign row_wait = row_valid && !row_ready;
  wire nosend_take = sel_any && sel_nosend;
  wire msg_done = (row_take && row_last) || nosend_take;

  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_src
      assign src_valid[c] = row_valid && (sel_class == c);
    end
  endgenerate
  assign src_row = sel_wr ? wr_row : {896'd0, rd_hdr};
  assign src_nslots = sel_wr ? wr_nslots : 4'd1;
  assign src_eom = row_last;

  // Take tags with the header row
  wire first_take = (row_take && (row_idx == 2'd0)) || nosend_take;
  assign rt_alloc_valid = first_take && !sel_wr;
  assign wt_alloc_valid = first_take && sel_wr;
  assign wr_sent = row_take && (row_idx == 2'd0) && sel_wr;

  // A flush drops the rest of a message whose header has gone
  wire flush_drop = lc_flush && sel_wr && (em_busy_q || row_take) && !msg_done;
  assign pc_ready = msg_done && !sel_wr;
  assign wp_pop   = (msg_done && sel_wr) || flush_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) em_wr_class_q <= 2'd0;
    else em_wr_class_q <= wr_class;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_busy_q <= 1'b0;
      em_lock_q <= 1'b0;
      em_sel_q <= 1'b0;
      em_row_q <= 2'd0;
      em_prefer_wr_q <= 1'b0;
    end else if (lc_flush) begin
      em_busy_q <= 1'b0;
      em_lock_q <= 1'b0;
      em_row_q  <= 2'd0;
    end else begin
      if (msg_done) begin
        em_busy_q <= 1'b0;
        em_lock_q <= 1'b0;
        em_row_q <= 2'd0;
        em_prefer_wr_q <= !sel_wr;
      end else if (row_take) begin
        em_busy_q <= 1'b1;
        em_lock_q <= 1'b0;
        em_sel_q  <= sel_wr;
        em_row_q  <= row_idx + 2'd1;
      end else if (row_valid) begin
        em_lock_q <= 1'b1;
        em_sel_q  <= sel_wr;
      end
    end
  end

endmodule
