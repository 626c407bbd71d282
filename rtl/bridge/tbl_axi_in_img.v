// Inbound bridge burst images

module tbl_axi_in_img (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire pa_valid,
    input wire pa_opened,
    input wire [1:0] pa_open_slot,
    input wire pa_close,
    input wire [1:0] pa_close_slot,
    input wire [7:0] pa_data_old,
    input wire [7:0] pa_data_new,
    input wire [15:0] pa_tgt,
    input wire [1023:0] pa_row,
    input wire [31:0] pa_pos,
    input wire [1:0] pa_ln_valid,
    input wire pa_ln_new,
    input wire [1:0] pa_ln_slot,
    input wire [5:0] pa_ln_idx,
    input wire [9:0] pa_ln_base,
    input wire [9:0] pa_ln_limit,
    input wire [63:0] pa_mask_old,
    input wire [15:0] pa_mask_new,
    input wire pa_read,
    input wire [1:0] pa_class,
    input wire [1:0] pa_port,
    input wire [7:0] pa_weight,
    input wire [7:0] pa_die,
    input wire [39:0] pa_blk,
    input wire [3:0] pa_start,
    input wire [4:0] pa_end,
    input wire [4:0] pa_nmsg,
    input wire [303:0] pa_msgs,
    input wire pa_ins,
    input wire [3:0] pa_ins_at,
    input wire [18:0] pa_ins_msg,
    output wire rq_abort2_valid,
    output wire [1:0] rq_abort2_class,
    output wire rq_abort2_read,
    output wire bq_valid,
    output wire bq_pend,
    output wire bq_read,
    output wire [1:0] bq_class,
    output wire [1:0] bq_port,
    output wire [7:0] bq_weight,
    output wire [7:0] bq_die,
    output wire [39:0] bq_blk,
    output wire [3:0] bq_start,
    output wire [4:0] bq_end,
    output wire [4:0] bq_nmsg,
    output wire [303:0] bq_msgs,
    output wire [2047:0] bq_data,
    output wire [255:0] bq_strb
);

  localparam integer MSG_W = 19;
  localparam integer MAX_MSGS = 16;
  localparam integer NSLOT = 4;

  // Hold the data of every open burst, written a cycle after the parse
  reg [2047:0] bu_data_q[0:NSLOT-1];
  reg [255:0] bu_strb_q[0:NSLOT-1];

  // Hold the slots of the parsed row
  reg sb_close_q;
  reg sb_valid_q;
  reg sb_opened_q;
  reg [1:0] sb_open_slot_q;
  reg [1:0] sb_close_slot_q;
  reg [15:0] sb_tgt_q;
  reg [1:0] sb_ln_slot_q;
  reg [1023:0] sb_row_q;
  reg [7:0] sb_data_old_q;
  reg [7:0] sb_data_new_q;
  reg [4*8-1:0] sb_pos_q;
  reg [1:0] sb_ln_valid_q;
  reg sb_ln_new_q;
  reg [2:0] sb_ln_idx_q[0:1];
  reg [4:0] sb_ln_base_q[0:1];
  reg [4:0] sb_ln_limit_q[0:1];
  reg [63:0] sb_mask_old_q;
  reg [15:0] sb_mask_new_q;

  // Hold the closed burst
  reg sb_read_q;
  reg [1:0] sb_class_q;
  reg [1:0] sb_port_q;
  reg [7:0] sb_weight_q;
  reg [7:0] sb_die_q;
  reg [39:0] sb_blk_q;
  reg [3:0] sb_start_q;
  reg [4:0] sb_end_q;
  reg [4:0] sb_nmsg_q;
  reg [MSG_W*MAX_MSGS-1:0] sb_msgs_q;
  reg sb_ins_q;
  reg [3:0] sb_ins_at_q;
  reg [MSG_W-1:0] sb_ins_msg_q;

  integer j;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid_q <= 1'b0;
      sb_opened_q <= 1'b0;
      sb_close_q <= 1'b0;
      sb_data_old_q <= 8'd0;
      sb_data_new_q <= 8'd0;
      sb_ln_valid_q <= 2'd0;
    end else if (lc_flush) begin
      sb_valid_q <= 1'b0;
      sb_opened_q <= 1'b0;
      sb_close_q <= 1'b0;
      sb_data_old_q <= 8'd0;
      sb_data_new_q <= 8'd0;
      sb_ln_valid_q <= 2'd0;
    end else begin
      sb_valid_q <= pa_valid || pa_close;
      sb_opened_q <= pa_opened;
      sb_close_q <= pa_close;
      sb_data_old_q <= pa_data_old;
      sb_data_new_q <= pa_data_new;
      sb_ln_valid_q <= pa_ln_valid;
    end
  end

  always @(posedge clk) begin
    sb_row_q <= pa_row;
    sb_pos_q <= pa_pos;
    sb_ln_new_q <= pa_ln_new;
    sb_ln_slot_q <= pa_ln_slot;
    sb_open_slot_q <= pa_open_slot;
    sb_close_slot_q <= pa_close_slot;
    sb_tgt_q <= pa_tgt;
    for (j = 0; j < 2; j = j + 1) begin
      sb_ln_idx_q[j]   <= pa_ln_idx[3*j+:3];
      sb_ln_base_q[j]  <= pa_ln_base[5*j+:5];
      sb_ln_limit_q[j] <= pa_ln_limit[5*j+:5];
    end
    sb_mask_old_q <= pa_mask_old;
    sb_mask_new_q <= pa_mask_new;
    sb_read_q <= pa_read;
    sb_class_q <= pa_class;
    sb_port_q <= pa_port;
    sb_weight_q <= pa_weight;
    sb_die_q <= pa_die;
    sb_blk_q <= pa_blk;
    sb_start_q <= pa_start;
    sb_end_q <= pa_end;
    sb_nmsg_q <= pa_nmsg;
    sb_msgs_q <= pa_msgs;
    sb_ins_q <= pa_ins;
    sb_ins_at_q <= pa_ins_at;
    sb_ins_msg_q <= pa_ins_msg;
  end

  // Shift strobe slots into place
  wire [255:0] sl_shift0 = {128'd0, sb_row_q[128*sb_ln_idx_q[0]+:128]} << {sb_ln_base_q[0], 4'd0};
  wire [255:0] sl_shift1 = {128'd0, sb_row_q[128*sb_ln_idx_q[1]+:128]} << {sb_ln_base_q[1], 4'd0};

  // Find the row slot that lands on each position of each burst
  reg [16*NSLOT-1:0] sb_hit_old;
  reg [15:0] sb_hit_new;
  reg [48*NSLOT-1:0] sb_src_old;
  reg [47:0] sb_src_new;
  reg [1:0] sb_t;
  always @* begin
    sb_hit_old = {16 * NSLOT{1'b0}};
    sb_hit_new = 16'd0;
    sb_src_old = {48 * NSLOT{1'b0}};
    sb_src_new = 48'd0;
    for (k = 0; k < 8; k = k + 1) begin
      sb_t = sb_tgt_q[2*k+:2];
      if (sb_data_old_q[k]) begin
        sb_hit_old[16*sb_t+sb_pos_q[4*k+:4]] = 1'b1;
        sb_src_old[48*sb_t+3*sb_pos_q[4*k+:4]+:3] = k[2:0];
      end
      if (sb_data_new_q[k]) begin
        sb_hit_new[sb_pos_q[4*k+:4]] = 1'b1;
        sb_src_new[3*sb_pos_q[4*k+:4]+:3] = k[2:0];
      end
    end
  end

  // Lay the strobe slots over the positions they cover
  reg [15:0] img_ln0;
  reg [15:0] img_ln1;
  reg [255:0] img_ln_strb;
  integer p;
  always @* begin
    img_ln_strb = 256'd0;
    for (p = 0; p < 16; p = p + 1) begin
      img_ln0[p] = sb_ln_valid_q[0] && (p[4:0] >= sb_ln_base_q[0]) &&
          (p[4:0] < sb_ln_base_q[0] + 5'd8) && (p[4:0] < sb_ln_limit_q[0]);
      img_ln1[p] = sb_ln_valid_q[1] && (p[4:0] >= sb_ln_base_q[1]) &&
          (p[4:0] < sb_ln_base_q[1] + 5'd8) && (p[4:0] < sb_ln_limit_q[1]);
      img_ln_strb[16*p+:16] = img_ln0[p] ? sl_shift0[16*p+:16] : sl_shift1[16*p+:16];
    end
  end

  // Update every open burst, and start the one opened in this cycle afresh
  reg [2047:0] img_old_data[0:NSLOT-1];
  reg [255:0] img_old_strb[0:NSLOT-1];
  reg [2047:0] img_new_data;
  reg [255:0] img_new_strb;
  integer n;
  always @* begin
    for (n = 0; n < NSLOT; n = n + 1) begin
      img_old_data[n] = bu_data_q[n];
      img_old_strb[n] = bu_strb_q[n];
      for (p = 0; p < 16; p = p + 1) begin
        if (sb_mask_old_q[16*n+p]) img_old_strb[n][16*p+:16] = 16'hFFFF;
        if ((img_ln0[p] || img_ln1[p]) && !sb_ln_new_q && (sb_ln_slot_q == n[1:0]))
          img_old_strb[n][16*p+:16] = img_ln_strb[16*p+:16];
        if (sb_hit_old[16*n+p])
          img_old_data[n][128*p+:128] = sb_row_q[128*sb_src_old[48*n+3*p+:3]+:128];
      end
    end
    img_new_data = bu_data_q[sb_open_slot_q];
    img_new_strb = 256'd0;
    for (p = 0; p < 16; p = p + 1) begin
      if (sb_mask_new_q[p]) img_new_strb[16*p+:16] = 16'hFFFF;
      if ((img_ln0[p] || img_ln1[p]) && sb_ln_new_q) img_new_strb[16*p+:16] = img_ln_strb[16*p+:16];
      if (sb_hit_new[p]) img_new_data[128*p+:128] = sb_row_q[128*sb_src_new[3*p+:3]+:128];
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < NSLOT; n = n + 1) begin
      if (sb_valid_q) begin
        if (sb_opened_q && (sb_open_slot_q == n[1:0])) begin
          bu_data_q[n] <= img_new_data;
          bu_strb_q[n] <= img_new_strb;
        end else begin
          bu_data_q[n] <= img_old_data[n];
          bu_strb_q[n] <= img_old_strb[n];
        end
      end
    end
  end

  // Release the closed burst's reservation on a flush
  assign rq_abort2_valid = lc_flush && sb_close_q;
  assign rq_abort2_class = sb_class_q;
  assign rq_abort2_read  = sb_read_q;

  // Add the message that the first header appended in the cycle of the close
  reg [MSG_W*MAX_MSGS-1:0] sb_msg_list;
  always @* begin
    sb_msg_list = sb_msgs_q;
    for (j = 0; j < MAX_MSGS; j = j + 1) begin
      if (sb_ins_q && (sb_ins_at_q == j[3:0])) sb_msg_list[MSG_W*j+:MSG_W] = sb_ins_msg_q;
    end
  end

  // Send the closed burst
  assign bq_valid = sb_close_q && !lc_flush;
  assign bq_pend = sb_close_q;
  assign bq_read = sb_read_q;
  assign bq_class = sb_class_q;
  assign bq_port = sb_port_q;
  assign bq_weight = sb_weight_q;
  assign bq_die = sb_die_q;
  assign bq_blk = sb_blk_q;
  assign bq_start = sb_start_q;
  assign bq_end = sb_end_q;
  assign bq_nmsg = sb_nmsg_q;
  assign bq_msgs = sb_msg_list;
  assign bq_data = img_old_data[sb_close_slot_q];
  assign bq_strb = img_old_strb[sb_close_slot_q];

endmodule
