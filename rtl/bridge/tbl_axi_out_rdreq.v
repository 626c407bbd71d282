// Outbound bridge read splitter

module tbl_axi_out_rdreq (
    input wire clk,
    input wire rst_n,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    input wire [5:0] s_axi_arid,
    input wire [47:0] s_axi_araddr,
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    // The class is taken from the upper two QoS bits
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3:0] s_axi_arqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [7:0] s_axi_aruser,
    output wire pc_valid,
    input wire pc_ready,
    output wire pc_fixed,
    output wire [5:0] pc_id,
    output wire [1:0] pc_class,
    output wire [7:0] pc_user,
    output wire [47:0] pc_addr,
    output wire [4:0] pc_rlen,
    output wire [7:0] pc_beat_addr,
    output wire [2:0] pc_size,
    output wire [7:0] pc_beats_m1,
    output wire pc_last
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PC_W = 1 + 6 + 2 + 8 + 48 + 5 + 8 + 3 + 8 + 1;

  reg ar_busy_q;
  reg ar_first_q;
  reg [11:0] ar_cur_q;
  reg [3:0] ar_start_slot_q;
  reg [8:0] ar_rem_q;
  reg [11:0] ar_wrap_mask_q;
  reg [3:0] ar_end_slot_q;
  reg [2:0] ar_size_q;
  reg [1:0] ar_burst_q;
  reg [5:0] ar_id_q;
  reg [1:0] ar_class_q;
  reg [7:0] ar_user_q;
  reg [35:0] ar_hi_q;

  wire fifo_full;
  wire fifo_empty;
  // The piece queue is steered by full and empty alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PC_W-1:0] fifo_head;

  // Accept a burst while the splitter is idle or sends its last piece; gated by reset so the
  // first edge after reset takes one
  wire ar_finish;
  assign s_axi_arready = rst_n && (!ar_busy_q || ar_finish);
  wire ar_take = s_axi_arvalid && s_axi_arready;

  // Piece bounds: end of the burst, of the 256 B block, or of the wrap window. The address is
  // aligned to the size, so the low bits of ~cur are ones and the shifts need no carry.
  wire is_wrap = (ar_burst_q == TBL_BURST_WRAP);
  wire is_fixed = (ar_burst_q == TBL_BURST_FIXED);
  wire [7:0] block_left = ~ar_cur_q[7:0];
  wire [8:0] to_block = {1'b0, block_left >> ar_size_q} + 9'd1;
  wire [11:0] wrap_mask = ar_wrap_mask_q;
  wire [11:0] wrap_lo = ar_cur_q & ~wrap_mask;
  wire [11:0] wrap_left = ~ar_cur_q & wrap_mask;
  wire [3:0] wrap_end_slot = ar_cur_q[7:4] | wrap_mask[7:4];
  // A wrap window holds at most 16 beats, and only the slot bits of its last byte are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] wrap_left_beats = wrap_left >> ar_size_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [8:0] to_wrap = wrap_left_beats[8:0] + 9'd1;
  wire at_wrap = is_wrap && (to_wrap <= to_block);
  wire [8:0] to_end = at_wrap ? to_wrap : to_block;
  wire at_burst = (ar_rem_q <= to_end);
  wire [7:0] piece_beats = at_burst ? ar_rem_q[7:0] : to_end[7:0];

  // A piece that does not end the burst ends a block or the wrap window, so the next address
  // needs no adder. The last slot of the burst is worked out when the burst is taken.
  wire [3:0] piece_first_slot = ar_first_q ? ar_start_slot_q : ar_cur_q[7:4];
  wire [3:0] piece_last_slot = at_burst ? ar_end_slot_q : (at_wrap ? wrap_end_slot : 4'hF);
  wire [4:0] piece_rlen = {1'b0, piece_last_slot} - {1'b0, piece_first_slot} + 5'd1;
  wire [11:0] next_cur = at_wrap ? wrap_lo : {ar_cur_q[11:8] + 4'd1, 8'd0};
  wire piece_final = is_fixed || at_burst;

  // Last slot of a burst: INCR ends at its last beat, WRAP just below its start
  wire [11:0] take_size_mask = (12'd1 << s_axi_arsize) - 12'd1;
  wire [11:0] take_aligned = s_axi_araddr[11:0] & ~take_size_mask;
  wire [11:0] take_wrap_mask = ({7'd0, ({1'b0, s_axi_arlen[3:0]} + 5'd1)} << s_axi_arsize) - 12'd1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] take_incr_span = ({12'd0, s_axi_arlen} + 20'd1) << s_axi_arsize;
  wire [11:0] take_incr_last = take_aligned + take_incr_span[11:0] - 12'd1;
  wire [11:0] take_wrap_last = (s_axi_araddr[11:0] & ~take_wrap_mask) |
      ((s_axi_araddr[11:0] - 12'd1) & take_wrap_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] take_end_slot = (s_axi_arburst == TBL_BURST_WRAP) ? take_wrap_last[7:4] :
      take_incr_last[7:4];

  // Queue a piece whenever there is room
  wire piece_go = ar_busy_q && !fifo_full;
  assign ar_finish = piece_go && piece_final;

  // Track the burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_busy_q <= 1'b0;
      ar_first_q <= 1'b0;
      ar_cur_q <= 12'd0;
      ar_start_slot_q <= 4'd0;
      ar_rem_q <= 9'd0;
      ar_wrap_mask_q <= 12'd0;
      ar_end_slot_q <= 4'd0;
      ar_size_q <= 3'd0;
      ar_burst_q <= 2'd0;
      ar_id_q <= 6'd0;
      ar_class_q <= 2'd0;
      ar_user_q <= 8'd0;
      ar_hi_q <= 36'd0;
    end else if (ar_take) begin
      ar_busy_q <= 1'b1;
      ar_first_q <= 1'b1;
      ar_cur_q <= take_aligned;
      ar_end_slot_q <= take_end_slot;
      ar_start_slot_q <= s_axi_araddr[7:4];
      ar_rem_q <= {1'b0, s_axi_arlen} + 9'd1;
      ar_wrap_mask_q <= take_wrap_mask;
      ar_size_q <= s_axi_arsize;
      ar_burst_q <= s_axi_arburst;
      ar_id_q <= s_axi_arid;
      ar_class_q <= s_axi_arqos[3:2];
      ar_user_q <= s_axi_aruser;
      ar_hi_q <= s_axi_araddr[47:12];
    end else if (piece_go) begin
      ar_first_q <= 1'b0;
      ar_cur_q   <= next_cur;
      // Subtract the bound alone, because the count is not used after the final piece
      ar_rem_q   <= ar_rem_q - to_end;
      if (piece_final) ar_busy_q <= 1'b0;
    end
  end

  // Queue pieces for the emitter
  wire [47:0] piece_addr = {ar_hi_q, ar_cur_q[11:8], piece_first_slot, 4'd0};
  wire [7:0] piece_beats_m1 = is_fixed ? ar_rem_q[7:0] - 8'd1 : piece_beats - 8'd1;
  wire [PC_W-1:0] piece_word = {
    is_fixed,
    ar_id_q,
    ar_class_q,
    ar_user_q,
    piece_addr,
    piece_rlen,
    ar_cur_q[7:0],
    ar_size_q,
    piece_beats_m1,
    piece_final
  };

  tbl_axi_out_fifo #(
      .WIDTH(PC_W),
      .DEPTH(2),
      .AW   (1)
  ) u_piece_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (piece_go),
      .push_data(piece_word),
      .pop      (pc_valid && pc_ready),
      .head     (fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  assign pc_valid = !fifo_empty;
  assign {pc_fixed, pc_id, pc_class, pc_user, pc_addr, pc_rlen, pc_beat_addr, pc_size, pc_beats_m1, pc_last} = fifo_head;

endmodule
