// Replay engine

module tbl_replay (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_flush,
    input wire [15:0] cfg_replay_timeout,
    input wire [7:0] cfg_retry_limit,
    input wire cm_store_valid,
    input wire cm_store_beat,
    input wire [1023:0] cm_store_data,
    output wire [9:0] rp_next_seq,
    output wire rp_space,
    input wire pr_ack_valid,
    input wire [9:0] pr_ack_seq,
    input wire pr_nak,
    output wire rp_replay_valid,
    output wire [2047:0] rp_replay_data,
    output wire [9:0] rp_replay_seq,
    output wire rp_replay_active,
    input wire cm_replay_take,
    output wire ev_replay,
    output wire ev_timeout,
    output wire rp_link_fail
);

  // The shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROWS = 2 * TBL_REPLAY_FLITS;
  localparam integer ROW_W = TBL_SEQ_W;

  // Prefetch states name what the RAM read port shows in this cycle
  localparam [1:0] PF_IDLE = 2'd0;
  localparam [1:0] PF_BEAT0 = 2'd1;
  localparam [1:0] PF_FULL = 2'd2;

  reg [TBL_SEQ_W-1:0] rp_oldest_q;
  reg [TBL_SEQ_W-1:0] rp_next_q;
  reg [TBL_SEQ_W-2:0] rp_store_row_q;
  reg rp_space_q;
  reg rp_active_q;
  reg [TBL_SEQ_W-1:0] rp_rd_seq_q;
  reg [TBL_SEQ_W-1:0] pf_seq_q;
  reg [1:0] pf_state_q;
  reg [TBL_BEAT_W-1:0] pf_beat0_q;
  reg [15:0] rp_timer_q;
  reg [7:0] rp_retries_q;
  reg ev_replay_q;
  reg ev_timeout_q;
  reg rp_link_fail_q;

  // Store beats from the commit stage
  wire store_now = cm_store_valid && !lc_flush;
  wire store_first = store_now && !cm_store_beat;
  wire [TBL_SEQ_W-2:0] store_row = cm_store_beat ? rp_store_row_q : rp_next_q[TBL_SEQ_W-2:0];

  // Check the ack against the window of unacked flits
  wire [TBL_SEQ_W-1:0] ack_offset = pr_ack_seq - rp_oldest_q;
  wire [TBL_SEQ_W-1:0] unacked = rp_next_q - rp_oldest_q;
  wire [TBL_SEQ_W-1:0] rd_offset = rp_rd_seq_q - rp_oldest_q;
  wire ack_in_window = pr_ack_valid && (ack_offset <= unacked);
  wire ack_progress = ack_in_window && (ack_offset != {TBL_SEQ_W{1'b0}});
  wire [TBL_SEQ_W-1:0] oldest_new = ack_in_window ? pr_ack_seq : rp_oldest_q;
  wire all_acked = (oldest_new == rp_next_q);
  wire [TBL_SEQ_W-1:0] next_new = rp_next_q + {{(TBL_SEQ_W - 1) {1'b0}}, store_first};
  wire [TBL_SEQ_W-1:0] unacked_new = next_new - oldest_new;

  // Replay timer, compared with at least so a timeout lowered by software still ends the wait
  wire timer_run = lc_up && (unacked != {TBL_SEQ_W{1'b0}});
  wire timeout = timer_run && (rp_timer_q >= cfg_replay_timeout);
  wire retries_spent = ({1'b0, rp_retries_q} + 9'd1) >= {1'b0, cfg_retry_limit};
  wire link_fail = timeout && retries_spent;

  // Go-back-N from the ack on a NAK, from the oldest on a timeout
  wire nak_start = ack_in_window && pr_nak && !all_acked;
  wire timeout_start = timeout && !retries_spent && !all_acked;
  wire replay_start = nak_start || timeout_start;

  // Skip flits that an ack frees, the prefetched one included
  wire ack_skip = rp_active_q && ack_progress && (ack_offset >= rd_offset);

  // Prefetch reads wait for store beats of flits committed before the replay
  wire pf_restart = replay_start || ack_skip || all_acked;
  wire more_to_read = rp_active_q && (rp_rd_seq_q != rp_next_q);
  wire pf_take = (pf_state_q == PF_FULL) && cm_replay_take;
  wire pf_room = (pf_state_q == PF_IDLE) || pf_take;
  wire read_beat0 = !pf_restart && !store_now && more_to_read && pf_room;

  // Beat 1 follows beat 0 at once, because no new flit is stored while a replay reads
  wire read_beat1 = !pf_restart && (pf_state_q == PF_BEAT0);

  // Replay RAM, beat b of seq s at row 2(s mod 512) + b
  wire ram_ce = store_now || read_beat0 || read_beat1;
  wire [ROW_W-1:0] ram_addr = store_now ? {store_row, cm_store_beat} :
      {(read_beat0 ? rp_rd_seq_q[TBL_SEQ_W-2:0] : pf_seq_q[TBL_SEQ_W-2:0]), read_beat1};
  wire [TBL_BEAT_W-1:0] ram_rdata;

  tbl_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(TBL_BEAT_W),
      .AW   (ROW_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (store_now),
      .addr (ram_addr),
      .wdata(cm_store_data),
      .rdata(ram_rdata)
  );

  // Hold beat 0 while beat 1 is read
  always @(posedge clk) begin
    if (pf_state_q == PF_BEAT0) pf_beat0_q <= ram_rdata;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_oldest_q <= {TBL_SEQ_W{1'b0}};
      rp_next_q <= {TBL_SEQ_W{1'b0}};
      rp_store_row_q <= {(TBL_SEQ_W - 1) {1'b0}};
      rp_space_q <= 1'b1;
      rp_active_q <= 1'b0;
      rp_rd_seq_q <= {TBL_SEQ_W{1'b0}};
      pf_seq_q <= {TBL_SEQ_W{1'b0}};
      pf_state_q <= PF_IDLE;
      rp_timer_q <= 16'd0;
      rp_retries_q <= 8'd0;
      ev_replay_q <= 1'b0;
      ev_timeout_q <= 1'b0;
      rp_link_fail_q <= 1'b0;
    end else if (lc_flush) begin
      rp_oldest_q <= {TBL_SEQ_W{1'b0}};
      rp_next_q <= {TBL_SEQ_W{1'b0}};
      rp_space_q <= 1'b1;
      rp_active_q <= 1'b0;
      rp_rd_seq_q <= {TBL_SEQ_W{1'b0}};
      pf_state_q <= PF_IDLE;
      rp_timer_q <= 16'd0;
      rp_retries_q <= 8'd0;
      ev_replay_q <= 1'b0;
      ev_timeout_q <= 1'b0;
      rp_link_fail_q <= 1'b0;
    end else begin
      // Window pointers and space
      if (store_first) rp_store_row_q <= rp_next_q[TBL_SEQ_W-2:0];
      rp_next_q   <= next_new;
      rp_oldest_q <= oldest_new;
      rp_space_q  <= !unacked_new[TBL_SEQ_W-1];

      // Timer and retry count
      if (!timer_run || ack_progress || replay_start || timeout) rp_timer_q <= 16'd0;
      else rp_timer_q <= rp_timer_q + 16'd1;
      if (ack_progress || link_fail) rp_retries_q <= 8'd0;
      else if (timeout) rp_retries_q <= rp_retries_q + 8'd1;

      ev_replay_q <= replay_start;
      ev_timeout_q <= timeout;
      rp_link_fail_q <= link_fail;

      // Replay pointer and prefetch
      if (replay_start) begin
        rp_active_q <= 1'b1;
        rp_rd_seq_q <= oldest_new;
        pf_state_q  <= PF_IDLE;
      end else if (all_acked) begin
        rp_active_q <= 1'b0;
        rp_rd_seq_q <= oldest_new;
        pf_state_q  <= PF_IDLE;
      end else if (ack_skip) begin
        rp_rd_seq_q <= oldest_new;
        pf_state_q  <= PF_IDLE;
      end else begin
        if (read_beat0) begin
          rp_rd_seq_q <= rp_rd_seq_q + 10'd1;
          pf_seq_q <= rp_rd_seq_q;
          pf_state_q <= PF_BEAT0;
        end else if (read_beat1) begin
          pf_state_q <= PF_FULL;
        end else if (pf_take) begin
          pf_state_q <= PF_IDLE;
        end
        if (rp_active_q && !more_to_read && (pf_state_q == PF_IDLE)) rp_active_q <= 1'b0;
      end
    end
  end

  assign rp_next_seq = rp_next_q;
  assign rp_space = rp_space_q;
  assign rp_replay_valid = (pf_state_q == PF_FULL);
  assign rp_replay_data = {ram_rdata, pf_beat0_q};
  assign rp_replay_seq = pf_seq_q;
  assign rp_replay_active = rp_active_q;
  assign ev_replay = ev_replay_q;
  assign ev_timeout = ev_timeout_q;
  assign rp_link_fail = rp_link_fail_q;

endmodule
