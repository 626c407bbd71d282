// Inbound bridge response row builder

module tbl_axi_in_rsp_row #(
    parameter [1:0] CLS = 2'd0
) (
    input wire [7:0] cfg_die_id,
    input wire [6143:0] img,

    // Current transaction and response
    input wire [364:0] cu_desc,
    input wire [1:0] cu_image,
    input wire [3:0] cu_resp,
    input wire [4:0] cu_left,
    input wire [3:0] cu_pos,
    input wire [4:0] cu_off,
    input wire [4:0] gr_slots,
    input wire cu_keep,

    // Oldest landed transaction
    input wire lh_ready,
    input wire [39:0] lh_blk,
    input wire [7:0] lh_die,
    input wire [1:0] lh_port,
    input wire [4:0] lh_nmsg,
    input wire [18:0] lh_msg,
    input wire [1:0] lh_image,
    input wire [3:0] lh_resp,

    output wire [1023:0] row,
    output wire [7:0] row_hdr,
    output wire [3:0] row_nslots,
    output wire row_eom,

    // Decisions of the emitter for this row
    output wire cu_ends,
    output wire em_ends,
    output wire rd_next,
    output wire nr_same,
    output wire nr_ends,
    output wire [3:0] nr_n,
    output wire [3:0] nr_pos,
    output wire [3:0] nr_pos_end
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Lay out the descriptor
  localparam integer D_MSGS = 0;
  localparam integer D_BLK = 314;
  localparam integer D_DIE = 354;
  localparam integer D_PORT = 362;
  localparam integer D_READ = 364;
  localparam integer MSG_W = 19;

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

  wire cu_read = cu_desc[D_READ];
  // The message list of the descriptor shifts as messages are sent, so the current
  // message is always the first and the count left is kept beside it
  wire [14:0] cu_msg = cu_desc[D_MSGS+:15];
  wire [4:0] cu_ext = cu_msg[4:0];
  wire [9:0] cu_tag = cu_msg[14:5];
  wire [39:0] cu_blk = cu_desc[D_BLK+:40];
  wire [7:0] cu_die = cu_desc[D_DIE+:8];
  wire [1:0] cu_port = cu_desc[D_PORT+:2];
  wire cu_last_msg = cu_read ? (cu_left <= 5'd1) : (cu_left <= 5'd8);

  // Send the rest of the current read response, up to a full row
  wire [5:0] cu_rest = 6'd1 + {1'b0, cu_ext} - {1'b0, cu_off};
  assign cu_ends = cu_rest <= 6'd8;
  wire [3:0] cu_n = cu_ends ? cu_rest[3:0] : 4'd8;

  // Find the next read response, in this transaction or, after its last one, at the
  // head of the landed queue once its beats are in the image
  assign nr_same = !cu_last_msg;
  wire [39:0] nr_blk = nr_same ? cu_blk : lh_blk;
  wire [7:0] nr_die = nr_same ? cu_die : lh_die;
  wire [1:0] nr_port = nr_same ? cu_port : lh_port;
  wire [MSG_W-1:0] nr_msg = nr_same ? cu_desc[D_MSGS+MSG_W+:MSG_W] : lh_msg;
  wire [3:0] nr_resp = nr_same ? cu_resp : lh_resp;
  wire [1:0] nr_image = nr_same ? cu_image : lh_image;
  wire [9:0] nr_tag = nr_msg[14:5];
  wire [4:0] nr_ext = nr_msg[4:0];
  assign nr_pos = nr_msg[18:15];
  assign nr_pos_end = nr_pos + nr_ext[3:0];
  wire [5:0] nr_total = 6'd1 + {1'b0, nr_ext};
  wire [3:0] nr_room = 4'd8 - cu_n;
  assign nr_ends = nr_total <= {2'b00, nr_room};
  assign nr_n = nr_ends ? nr_total[3:0] : nr_room;
  wire nr_last = nr_same ? (cu_left <= 5'd2) : (lh_nmsg == 5'd1);

  // Start the next response in the free slots of the row when the message group
  // stays within the largest message. A row ends at most one transaction, because
  // one retire a cycle is shared by the classes.
  wire [5:0] gr_total = {1'b0, gr_slots} + {2'b00, cu_n} + nr_total;
  wire nr_avail = nr_same || (lh_ready && !(nr_last && nr_ends));
  wire nr_want = cu_read && cu_ends && (cu_n != 4'd8) && nr_avail &&
      (gr_total <= TBL_MSG_MAX_SLOTS[5:0]);

  // Keep a row that waits for its source unchanged, even when the next response
  // becomes ready meanwhile
  assign rd_next = nr_want && !cu_keep;
  wire [3:0] rd_n = cu_n + (rd_next ? nr_n : 4'd0);
  wire rd_eom = cu_ends && !(rd_next && !nr_ends);
  wire rd_ends = cu_ends && (cu_last_msg || (rd_next && nr_same && nr_ends && nr_last));
  assign em_ends = cu_read ? rd_ends : cu_last_msg;

  assign row_nslots = !cu_read ? ((cu_left > 5'd8) ? 4'd8 : cu_left[3:0]) : rd_n;
  assign row_eom = !cu_read || rd_eom;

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
      wire [13:0] wr_msg = cu_desc[D_MSGS+MSG_W*gk+5+:14];
      assign wr_row[128*gk+:128] = ({1'b0, gk[3:0]} >= cu_left) ? 128'd0 : {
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
