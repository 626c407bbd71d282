// Outbound bridge message emitter

module tbl_axi_out_emit #(
    parameter [1:0] PORT = 2'd0
) (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire [7:0] cfg_die_id,
    input wire [7:0] cfg_weight,

    // Read splitter and read tracker
    input wire pc_valid,
    output wire pc_ready,
    input wire pc_fixed,
    input wire [1:0] pc_class,
    input wire [7:0] pc_user,
    input wire [47:0] pc_addr,
    input wire [4:0] pc_rlen,
    output wire rt_alloc_valid,
    input wire [7:0] rt_alloc_tag,
    input wire rt_full,

    // Write splitter and write tracker
    input wire wp_valid,
    output wire wp_pop,
    input wire wp_nosend,
    input wire [1:0] wp_class,
    input wire [7:0] wp_user,
    input wire [47:0] wp_addr,
    input wire [4:0] wp_len,
    input wire wr_partial,
    input wire [2047:0] wp_data,
    input wire [255:0] wp_strb,
    output wire wr_sent,
    output wire [1:0] wr_class,
    output wire wt_alloc_valid,
    input wire [9:0] wt_alloc_tag,
    input wire wt_full,

    // Link sources of the four classes
    output wire [3:0] src_valid,
    input wire [3:0] src_ready,
    output wire [1023:0] src_row,
    output wire [3:0] src_nslots,
    output wire src_eom
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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
