// Inbound bridge response row builder

module tbl_axi_in_rsp_row #(
    parameter [1:0] CLS = 2'd0
) (
    input wire [7:0] cfg_die_id,
    input wire [6143:0] img,

    // Current transaction and response
    input wire cu_read,
    input wire [1:0] cu_image,
    input wire [3:0] cu_pos,
    input wire [4:0] cu_off,
    input wire [3:0] cu_n,
    input wire [39:0] cu_blk,
    input wire [7:0] cu_die,
    input wire [1:0] cu_port,
    input wire [3:0] cu_resp,
    input wire [4:0] cu_ext,
    input wire [9:0] cu_tag,
    input wire [4:0] cu_wr_left,
    input wire [111:0] cu_wr_msgs,

    // Next read response placed behind the current one
    input wire rd_next,
    input wire [1:0] nr_image,
    input wire [3:0] nr_pos,
    input wire [39:0] nr_blk,
    input wire [7:0] nr_die,
    input wire [1:0] nr_port,
    input wire [3:0] nr_resp,
    input wire [4:0] nr_ext,
    input wire [9:0] nr_tag,

    output wire [1023:0] row,
    output wire [7:0] row_hdr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Give a read the code of the beats its data lies in, the larger one when it spans both.
  // A one-beat burst carries its code in both halves.
  function automatic [1:0] msg_resp;
    input [3:0] resp;
    input [3:0] pos;
    input [4:0] ext;
    reg lo;
    reg hi;
    begin
      lo = !pos[3];
      hi = ({2'b00, pos} + {1'b0, ext}) > 6'd8;
      if (lo && hi) msg_resp = (resp[3:2] > resp[1:0]) ? resp[3:2] : resp[1:0];
      else if (hi) msg_resp = resp[3:2];
      else msg_resp = resp[1:0];
    end
  endfunction

  wire [1:0] cu_code = cu_read ? msg_resp(cu_resp, cu_pos, cu_ext) : cu_resp[1:0];
  wire [1:0] nr_code = msg_resp(nr_resp, nr_pos, nr_ext);

  // Build the header
  wire [127:0] hdr = {
    32'd0,
    cu_blk,
    cu_pos,
    4'd0,
    1'b0,
    5'd0,
    cu_code,
    cu_die,
    cfg_die_id,
    cu_tag,
    cu_port,
    1'b0,
    cu_read ? cu_ext : 5'd0,
    1'b0,
    1'b1,
    CLS,
    cu_read ? TBL_OP_RD_RSP : TBL_OP_WR_RSP
  };

  // Shift by whole slots, keeping only the slots that can still reach the row
  wire [2047:0] img_cur = (cu_image == 2'd2) ? img[4096+:2048] :
      (cu_image == 2'd1) ? img[2048+:2048] : img[0+:2048];
  wire [2175:0] img_ext = {img_cur, 128'd0};
  wire [4:0] row_shift = {1'b0, cu_pos} + cu_off;
  wire [17*128-1:0] sh16 = row_shift[4] ? {{16{128'd0}}, img_ext[16*128+:128]} : img_ext;
  wire [15*128-1:0] sh8 = row_shift[3] ? {{6{128'd0}}, sh16[8*128+:9*128]} : sh16[0+:15*128];
  wire [11*128-1:0] sh4 = row_shift[2] ? sh8[4*128+:11*128] : sh8[0+:11*128];
  wire [9*128-1:0] sh2 = row_shift[1] ? sh4[2*128+:9*128] : sh4[0+:9*128];
  wire [8*128-1:0] sh1 = row_shift[0] ? sh2[1*128+:8*128] : sh2[0+:8*128];
  wire [1023:0] cur_row = (cu_off == 5'd0) ? {sh1[1023:128], hdr} : sh1;

  wire [127:0] nr_hdr = {
    32'd0,
    nr_blk,
    nr_pos,
    4'd0,
    1'b0,
    5'd0,
    nr_code,
    nr_die,
    cfg_die_id,
    nr_tag,
    nr_port,
    1'b0,
    nr_ext,
    1'b0,
    1'b1,
    CLS,
    TBL_OP_RD_RSP
  };

  // Align the next response's data at slot 1, then place it behind the current one
  wire [2047:0] img_next = (nr_image == 2'd2) ? img[4096+:2048] :
      (nr_image == 2'd1) ? img[2048+:2048] : img[0+:2048];
  wire [2175:0] nx_ext = {img_next, 128'd0};
  wire [15*128-1:0] nx8 = nr_pos[3] ? {{6{128'd0}}, nx_ext[8*128+:9*128]} : nx_ext[0+:15*128];
  wire [11*128-1:0] nx4 = nr_pos[2] ? nx8[4*128+:11*128] : nx8[0+:11*128];
  wire [9*128-1:0] nx2 = nr_pos[1] ? nx4[2*128+:9*128] : nx4[0+:9*128];
  wire [8*128-1:0] nx1 = nr_pos[0] ? nx2[1*128+:8*128] : nx2[0+:8*128];
  wire [1023:0] nx_row = nx1 << (128 * cu_n);

  reg [1023:0] rd_row;
  integer rs;
  always @* begin
    for (rs = 0; rs < 8; rs = rs + 1) begin
      if (!rd_next || (rs < cu_n)) rd_row[128*rs+:128] = cur_row[128*rs+:128];
      else if (rs[3:0] == cu_n) rd_row[128*rs+:128] = nr_hdr;
      else rd_row[128*rs+:128] = nx_row[128*rs+:128];
    end
  end

  // Answer up to eight writes of a burst in one row, a header slot each
  wire [1023:0] wr_row;
  genvar gk;
  generate
    for (gk = 0; gk < 8; gk = gk + 1) begin : g_wr
      wire [13:0] wr_msg = cu_wr_msgs[14*gk+:14];
      assign wr_row[128*gk+:128] = ({1'b0, gk[3:0]} >= cu_wr_left) ? 128'd0 : {
        32'd0,
        cu_blk,
        wr_msg[13:10],
        4'd0,
        1'b0,
        5'd0,
        cu_resp[1:0],
        cu_die,
        cfg_die_id,
        wr_msg[9:0],
        cu_port,
        1'b0,
        5'd0,
        1'b0,
        1'b1,
        CLS,
        TBL_OP_WR_RSP
      };
    end
  endgenerate

  assign row = cu_read ? rd_row : wr_row;

  // Mark the headers placed in the row
  wire [7:0] rd_hdr = {7'd0, cu_off == 5'd0} | ({7'd0, rd_next} << cu_n);
  assign row_hdr = cu_read ? rd_hdr : 8'hff;

endmodule
