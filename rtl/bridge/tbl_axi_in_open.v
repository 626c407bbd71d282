// Inbound bridge open bursts

module tbl_axi_in_open (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    output wire [3:0] bs_open,
    output wire [7:0] bs_class,
    output wire [3:0] bs_read,
    output wire [3:0] bs_partial,
    output wire [7:0] bs_port,
    output wire [31:0] bs_die,
    output wire [159:0] bs_blk,
    output wire [19:0] bs_end,
    output wire [19:0] bs_nmsg,
    output wire [1:0] bs_victim,
    output wire tc_valid,
    output wire [1:0] tc_slot,
    input wire busy_valid,
    input wire [1:0] busy_slot,
    input wire room_rd,
    input wire room_wr,
    input wire room_wr_two,
    input wire data_wait,
    input wire op_valid,
    input wire [1:0] op_slot,
    input wire [1:0] op_class,
    input wire op_read,
    input wire op_partial,
    input wire [1:0] op_port,
    input wire [7:0] op_weight,
    input wire [7:0] op_die,
    input wire [39:0] op_blk,
    input wire [3:0] op_start,
    input wire [4:0] op_end,
    input wire [4:0] op_nmsg,
    input wire [303:0] op_msgs,
    input wire ap1_valid,
    input wire [1:0] ap1_slot,
    input wire [18:0] ap1_msg,
    input wire [4:0] ap1_end,
    input wire [15:0] ap1_mask,
    input wire ap2_valid,
    input wire [1:0] ap2_slot,
    input wire [18:0] ap2_msg,
    input wire [4:0] ap2_end,
    input wire [15:0] ap2_mask,
    input wire cl_valid,
    input wire [1:0] cl_slot,
    output wire [63:0] cl_mask_old,
    output wire cl_read,
    output wire [1:0] cl_class,
    output wire [1:0] cl_port,
    output wire [7:0] cl_weight,
    output wire [7:0] cl_die,
    output wire [39:0] cl_blk,
    output wire [3:0] cl_start,
    output wire [4:0] cl_end,
    output wire [4:0] cl_nmsg,
    output wire [303:0] cl_msgs,
    output wire [3:0] cl_at,
    output wire [11:0] ab_cls,
    output wire [15:0] ab_rows
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MSG_W = 19;
  localparam integer MAX_MSGS = 16;
  localparam integer NSLOT = 4;
  localparam integer IDLE_CLOSE = TBL_IN_MERGE_WAIT;
  localparam integer IDLE_WAIT = 2 * TBL_IN_MERGE_WAIT - 1;
  localparam integer IDLE_LATE = 255;

  // Hold up to four open bursts, each of its own source port and class
  reg [NSLOT-1:0] bu_open_q;
  reg [1:0] bu_class_q[0:NSLOT-1];
  reg [NSLOT-1:0] bu_read_q;
  reg [NSLOT-1:0] bu_partial_q;
  reg [1:0] bu_port_q[0:NSLOT-1];
  reg [7:0] bu_weight_q[0:NSLOT-1];
  reg [7:0] bu_die_q[0:NSLOT-1];
  reg [39:0] bu_blk_q[0:NSLOT-1];
  reg [3:0] bu_start_q[0:NSLOT-1];
  reg [4:0] bu_end_q[0:NSLOT-1];
  reg [4:0] bu_nmsg_q[0:NSLOT-1];
  reg [MSG_W*MAX_MSGS-1:0] bu_msgs_q[0:NSLOT-1];
  reg [7:0] bu_idle_q[0:NSLOT-1];
  reg [NSLOT-1:0] bu_stale_q;
  reg [NSLOT-1:0] bu_wait_q;
  reg [NSLOT-1:0] bu_late_q;
  reg [1:0] vi_ptr_q;

  genvar g;
  generate
    for (g = 0; g < NSLOT; g = g + 1) begin : g_state
      assign bs_class[2*g+:2] = bu_class_q[g];
      assign bs_port[2*g+:2]  = bu_port_q[g];
      assign bs_die[8*g+:8]   = bu_die_q[g];
      assign bs_blk[40*g+:40] = bu_blk_q[g];
      assign bs_end[5*g+:5]   = bu_end_q[g];
      assign bs_nmsg[5*g+:5]  = bu_nmsg_q[g];
    end
  endgenerate

  assign bs_open = bu_open_q;
  assign bs_read = bu_read_q;
  assign bs_partial = bu_partial_q;

  // Open a new source's burst in a free slot, or else in the slot of an idle burst, or else
  // in the next slot in turn
  reg [1:0] vi_slot;
  integer vs;
  always @* begin
    vi_slot = vi_ptr_q;
    for (vs = NSLOT - 1; vs >= 0; vs = vs - 1) begin
      if (bu_stale_q[vs]) vi_slot = vs[1:0];
    end
    for (vs = NSLOT - 1; vs >= 0; vs = vs - 1) begin
      if (!bu_open_q[vs]) vi_slot = vs[1:0];
    end
  end

  assign bs_victim = vi_slot;

  // Close an idle burst from flops alone, ahead of the headers. A header of its slot may
  // open a new burst in the same cycle, and the message in progress keeps its burst open.
  // An idle write waits for room for itself and one more burst, so a header that closes
  // in the next cycle is not held behind it. Room for one will do after IDLE_WAIT cycles
  // while the headers wait for write data room anyway, and after IDLE_LATE cycles always.
  reg tc_any;
  reg [1:0] tc_pick;
  reg tc_room;
  integer t;
  always @* begin
    tc_any  = 1'b0;
    tc_pick = 2'd0;
    for (t = NSLOT - 1; t >= 0; t = t - 1) begin
      tc_room = bu_read_q[t] ? room_rd :
          (room_wr_two || (room_wr && ((bu_wait_q[t] && data_wait) || bu_late_q[t])));
      if (bu_open_q[t] && bu_stale_q[t] && !(busy_valid && (busy_slot == t[1:0])) && tc_room) begin
        tc_any  = 1'b1;
        tc_pick = t[1:0];
      end
    end
  end

  // Leave the flush out of the timer close, since the parser gates its close with it
  assign tc_valid = tc_any;
  assign tc_slot  = tc_pick;

  // Decode the append positions from flops
  reg [MAX_MSGS-1:0] ap_at0[0:NSLOT-1];
  reg [MAX_MSGS-1:0] ap_at1[0:NSLOT-1];
  reg [4:0] ap_inc1[0:NSLOT-1];
  reg [4:0] ap_inc2[0:NSLOT-1];
  integer a;
  always @* begin
    for (a = 0; a < NSLOT; a = a + 1) begin
      ap_at0[a]  = {{MAX_MSGS - 1{1'b0}}, 1'b1} << bu_nmsg_q[a][3:0];
      ap_at1[a]  = {ap_at0[a][MAX_MSGS-2:0], ap_at0[a][MAX_MSGS-1]};
      ap_inc1[a] = bu_nmsg_q[a] + 5'd1;
      ap_inc2[a] = bu_nmsg_q[a] + 5'd2;
    end
  end

  // Append headers to the open bursts. The second header lands behind the first when both
  // append to one burst, and the late hits only pick among positions decoded ahead.
  reg [4:0] o_end[0:NSLOT-1];
  reg [4:0] o_nmsg[0:NSLOT-1];
  reg [MSG_W*MAX_MSGS-1:0] o_msgs[0:NSLOT-1];
  reg [16*NSLOT-1:0] o_mask;
  reg ap_hit1;
  reg ap_hit2;
  integer u;
  integer k;
  always @* begin
    for (u = 0; u < NSLOT; u = u + 1) begin
      ap_hit1 = ap1_valid && (ap1_slot == u[1:0]);
      ap_hit2 = ap2_valid && (ap2_slot == u[1:0]);
      o_end[u] = ap_hit2 ? ap2_end : ap_hit1 ? ap1_end : bu_end_q[u];
      o_nmsg[u] = (ap_hit1 && ap_hit2) ? ap_inc2[u] :
          (ap_hit1 || ap_hit2) ? ap_inc1[u] : bu_nmsg_q[u];
      o_mask[16*u+:16] = (ap_hit1 ? ap1_mask : 16'd0) | (ap_hit2 ? ap2_mask : 16'd0);
      o_msgs[u] = bu_msgs_q[u];
      for (k = 0; k < MAX_MSGS; k = k + 1) begin
        if (ap_hit2 && (ap_hit1 ? ap_at1[u][k] : ap_at0[u][k])) o_msgs[u][MSG_W*k+:MSG_W] = ap2_msg;
        else if (ap_hit1 && ap_at0[u][k]) o_msgs[u][MSG_W*k+:MSG_W] = ap1_msg;
      end
    end
  end

  // Count idle cycles ahead of the headers
  reg [7:0] id_next[0:NSLOT-1];
  integer i;
  always @* begin
    for (i = 0; i < NSLOT; i = i + 1) begin
      if (!bu_open_q[i]) id_next[i] = 8'd0;
      else if (bu_idle_q[i] != IDLE_LATE[7:0]) id_next[i] = bu_idle_q[i] + 8'd1;
      else id_next[i] = bu_idle_q[i];
    end
  end

  // Update the open bits, idle counts and the turn of the next slot. The idle limits are kept
  // as flags beside the counts, so the timer and the victim read flops only.
  integer w;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bu_open_q <= {NSLOT{1'b0}};
      vi_ptr_q  <= 2'd0;
      for (w = 0; w < NSLOT; w = w + 1) bu_idle_q[w] <= 8'd0;
      bu_stale_q <= {NSLOT{1'b0}};
      bu_wait_q  <= {NSLOT{1'b0}};
      bu_late_q  <= {NSLOT{1'b0}};
    end else if (lc_flush) begin
      bu_open_q <= {NSLOT{1'b0}};
    end else begin
      if (op_valid && (op_slot == vi_ptr_q)) vi_ptr_q <= vi_ptr_q + 2'd1;
      for (w = 0; w < NSLOT; w = w + 1) begin
        if (op_valid && (op_slot == w[1:0])) bu_open_q[w] <= 1'b1;
        else if (cl_valid && (cl_slot == w[1:0])) bu_open_q[w] <= 1'b0;
        if ((op_valid && (op_slot == w[1:0])) || (ap1_valid && (ap1_slot == w[1:0])) ||
            (ap2_valid && (ap2_slot == w[1:0]))) begin
          bu_idle_q[w]  <= 8'd0;
          bu_stale_q[w] <= 1'b0;
          bu_wait_q[w]  <= 1'b0;
          bu_late_q[w]  <= 1'b0;
        end else begin
          bu_idle_q[w]  <= id_next[w];
          bu_stale_q[w] <= (id_next[w] >= IDLE_CLOSE[7:0]);
          bu_wait_q[w]  <= (id_next[w] >= IDLE_WAIT[7:0]);
          bu_late_q[w]  <= (id_next[w] == IDLE_LATE[7:0]);
        end
      end
    end
  end

  // Keep burst fields without reset, since they are read only under their open bit
  always @(posedge clk) begin
    for (w = 0; w < NSLOT; w = w + 1) begin
      if (op_valid && (op_slot == w[1:0])) begin
        bu_class_q[w] <= op_class;
        bu_read_q[w] <= op_read;
        bu_partial_q[w] <= op_partial;
        bu_port_q[w] <= op_port;
        bu_weight_q[w] <= op_weight;
        bu_die_q[w] <= op_die;
        bu_blk_q[w] <= op_blk;
        bu_start_q[w] <= op_start;
        bu_end_q[w] <= op_end;
        bu_nmsg_q[w] <= op_nmsg;
        bu_msgs_q[w] <= op_msgs;
      end else begin
        bu_end_q[w]  <= o_end[w];
        bu_nmsg_q[w] <= o_nmsg[w];
        bu_msgs_q[w] <= o_msgs[w];
      end
    end
  end

  // Sum the reservations of every open write burst, returned on a flush
  reg [11:0] ab_cls_sum;
  reg [15:0] ab_rows_sum;
  integer x;
  always @* begin
    ab_cls_sum  = 12'd0;
    ab_rows_sum = 16'd0;
    for (x = 0; x < NSLOT; x = x + 1) begin
      if (bu_open_q[x] && !bu_read_q[x]) begin
        ab_cls_sum[3*bu_class_q[x]+:3]  = ab_cls_sum[3*bu_class_q[x]+:3] + 3'd1;
        ab_rows_sum[4*bu_class_q[x]+:4] = ab_rows_sum[4*bu_class_q[x]+:4] + 4'd1;
      end
    end
  end

  assign ab_cls = lc_flush ? ab_cls_sum : 12'd0;
  assign ab_rows = lc_flush ? ab_rows_sum : 16'd0;

  // Present the closing burst with this cycle's appends, except its messages. Only the first
  // header can append to a closing burst, and the image stage adds that message at cl_at, a
  // cycle later, which keeps the append decisions off the wide message select.
  assign cl_mask_old = o_mask;
  assign cl_read = bu_read_q[cl_slot];
  assign cl_class = bu_class_q[cl_slot];
  assign cl_port = bu_port_q[cl_slot];
  assign cl_weight = bu_weight_q[cl_slot];
  assign cl_die = bu_die_q[cl_slot];
  assign cl_blk = bu_blk_q[cl_slot];
  assign cl_start = bu_start_q[cl_slot];
  assign cl_end = o_end[cl_slot];
  assign cl_nmsg = o_nmsg[cl_slot];
  assign cl_msgs = bu_msgs_q[cl_slot];
  assign cl_at = bu_nmsg_q[cl_slot][3:0];

endmodule
