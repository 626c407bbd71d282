// Replay engine

module tbl_replay (
    clk,
    rst_n,
    lc_up,
    lc_flush,
    cfg_replay_timeout,
    cfg_retry_limit,
    cm_store_valid,
    cm_store_beat,
    cm_store_data,
    rp_next_seq,
    rp_space,
    pr_ack_valid,
    pr_ack_seq,
    pr_nak,
    rp_replay_valid,
    rp_replay_data,
    rp_replay_seq,
    rp_replay_active,
    cm_replay_take,
    ev_replay,
    ev_timeout,
    rp_link_fail
);

  // The shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sizes, reduced only for the formal proofs
  parameter integer SEQ_W = TBL_SEQ_W;
  parameter integer BEAT_W = TBL_BEAT_W;

  input wire clk;
  input wire rst_n;
  input wire lc_up;
  input wire lc_flush;
  input wire [15:0] cfg_replay_timeout;
  input wire [7:0] cfg_retry_limit;
  input wire cm_store_valid;
  input wire cm_store_beat;
  input wire [BEAT_W-1:0] cm_store_data;
  output wire [SEQ_W-1:0] rp_next_seq;
  output wire rp_space;
  input wire pr_ack_valid;
  input wire [SEQ_W-1:0] pr_ack_seq;
  input wire pr_nak;
  output wire rp_replay_valid;
  output wire [2*BEAT_W-1:0] rp_replay_data;
  output wire [SEQ_W-1:0] rp_replay_seq;
  output wire rp_replay_active;
  input wire cm_replay_take;
  output wire ev_replay;
  output wire ev_timeout;
  output wire rp_link_fail;

  localparam integer ROWS = 1 << SEQ_W;
  localparam integer ROW_W = SEQ_W;

  // Two flits read ahead cover the two-cycle read latency at one flit per two cycles
  localparam [1:0] READ_AHEAD = 2'd2;

  reg [SEQ_W-1:0] rp_oldest_q;
  reg [SEQ_W-1:0] rp_next_q;
  reg [SEQ_W-2:0] rp_store_row_q;
  reg rp_space_q;
  reg rp_active_q;
  reg [SEQ_W-1:0] rp_rd_seq_q;
  reg [SEQ_W-1:0] rp_head_q;
  reg [1:0] rp_owned_q;
  reg [15:0] rp_timer_q;
  reg [7:0] rp_retries_q;
  reg ev_replay_q;
  reg ev_timeout_q;
  reg rp_link_fail_q;

  // RAM port register and the read pipeline behind it
  reg ram_ce_q;
  reg ram_we_q;
  reg [ROW_W-1:0] ram_addr_q;
  reg [BEAT_W-1:0] ram_wdata_q;
  reg rd0_s1_q;
  reg rd1_s1_q;
  reg rd0_s2_q;
  reg rd1_s2_q;
  reg rd1_held_q;

  // Replayed flit on offer, and beat 0 of the flit behind it
  reg out_valid_q;
  reg [BEAT_W-1:0] out_beat0_q;
  reg [BEAT_W-1:0] out_beat1_q;
  reg [BEAT_W-1:0] stage_beat0_q;

  // Store beats from the commit stage
  wire store_now = cm_store_valid && !lc_flush;
  wire store_first = store_now && !cm_store_beat;
  wire [SEQ_W-2:0] store_row = cm_store_beat ? rp_store_row_q : rp_next_q[SEQ_W-2:0];

  // Check the ack against the window of unacked flits
  wire [SEQ_W-1:0] ack_offset = pr_ack_seq - rp_oldest_q;
  wire [SEQ_W-1:0] unacked = rp_next_q - rp_oldest_q;
  wire [SEQ_W-1:0] head_offset = rp_head_q - rp_oldest_q;
  wire ack_in_window = pr_ack_valid && (ack_offset <= unacked);
  wire ack_progress = ack_in_window && (ack_offset != {SEQ_W{1'b0}});
  wire [SEQ_W-1:0] oldest_new = ack_in_window ? pr_ack_seq : rp_oldest_q;
  wire all_acked = (oldest_new == rp_next_q);
  wire [SEQ_W-1:0] next_new = rp_next_q + {{(SEQ_W - 1) {1'b0}}, store_first};
  wire [SEQ_W-1:0] unacked_new = next_new - oldest_new;

  // Replay timer, compared with at least so a timeout lowered by software still ends the wait
  wire timer_run = lc_up && (unacked != {SEQ_W{1'b0}});
  wire timeout = timer_run && (rp_timer_q >= cfg_replay_timeout);
  wire retries_spent = ({1'b0, rp_retries_q} + 9'd1) >= {1'b0, cfg_retry_limit};
  wire link_fail = timeout && retries_spent;

  // Go-back-N from the ack on a NAK, from the oldest on a timeout
  wire nak_start = ack_in_window && pr_nak && !all_acked;
  wire timeout_start = timeout && !retries_spent && !all_acked;
  wire replay_start = nak_start || timeout_start;

  // Skip flits that an ack frees, once it frees the flit on offer
  wire ack_skip = rp_active_q && ack_in_window && (ack_offset > head_offset);

  // Drop every read in flight on a restart
  wire rd_restart = replay_start || ack_skip || all_acked;
  wire more_to_read = rp_active_q && (rp_rd_seq_q != rp_next_q);
  wire read_room = (rp_owned_q != READ_AHEAD) || cm_replay_take;

  // Read beat 1 right after beat 0. No store can fall between them, because new
  // flits are committed only outside a replay and stores hold back beat 0 reads.
  wire rd_issue1 = rd0_s1_q && !rd_restart && !lc_flush;
  wire rd_issue0 = more_to_read && read_room && !rd_restart && !lc_flush && !store_now && !rd0_s1_q;

  // Move a flit to the offer once its beat 1 is on the read data
  wire rd1_ready = rd1_s2_q || rd1_held_q;
  wire out_load = rd1_ready && (!out_valid_q || cm_replay_take);

  // Register the RAM port, beat b of seq s at row 2(s mod 512) + b
  wire [ROW_W-1:0] ram_addr_d = store_now ? {store_row, cm_store_beat} :
      rd_issue1 ? {ram_addr_q[ROW_W-1:1], 1'b1} : {rp_rd_seq_q[SEQ_W-2:0], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_ce_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_ce_q <= store_now || rd_issue0 || rd_issue1;
      ram_we_q <= store_now;
    end
  end

  always @(posedge clk) begin
    if (store_now || rd_issue0 || rd_issue1) ram_addr_q <= ram_addr_d;
    if (store_now) ram_wdata_q <= cm_store_data;
  end

  wire [BEAT_W-1:0] ram_rdata;

  tbl_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(BEAT_W),
      .AW   (ROW_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce_q),
      .we   (ram_we_q),
      .addr (ram_addr_q),
      .wdata(ram_wdata_q),
      .rdata(ram_rdata)
  );

  // Capture read beats
  always @(posedge clk) begin
    if (rd0_s2_q) stage_beat0_q <= ram_rdata;
    if (out_load) begin
      out_beat0_q <= stage_beat0_q;
      out_beat1_q <= ram_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_oldest_q <= {SEQ_W{1'b0}};
      rp_next_q <= {SEQ_W{1'b0}};
      rp_store_row_q <= {(SEQ_W - 1) {1'b0}};
      rp_space_q <= 1'b1;
      rp_active_q <= 1'b0;
      rp_rd_seq_q <= {SEQ_W{1'b0}};
      rp_head_q <= {SEQ_W{1'b0}};
      rp_owned_q <= 2'd0;
      rd0_s1_q <= 1'b0;
      rd1_s1_q <= 1'b0;
      rd0_s2_q <= 1'b0;
      rd1_s2_q <= 1'b0;
      rd1_held_q <= 1'b0;
      out_valid_q <= 1'b0;
      rp_timer_q <= 16'd0;
      rp_retries_q <= 8'd0;
      ev_replay_q <= 1'b0;
      ev_timeout_q <= 1'b0;
      rp_link_fail_q <= 1'b0;
    end else if (lc_flush) begin
      rp_oldest_q <= {SEQ_W{1'b0}};
      rp_next_q <= {SEQ_W{1'b0}};
      rp_space_q <= 1'b1;
      rp_active_q <= 1'b0;
      rp_rd_seq_q <= {SEQ_W{1'b0}};
      rp_head_q <= {SEQ_W{1'b0}};
      rp_owned_q <= 2'd0;
      rd0_s1_q <= 1'b0;
      rd1_s1_q <= 1'b0;
      rd0_s2_q <= 1'b0;
      rd1_s2_q <= 1'b0;
      rd1_held_q <= 1'b0;
      out_valid_q <= 1'b0;
      rp_timer_q <= 16'd0;
      rp_retries_q <= 8'd0;
      ev_replay_q <= 1'b0;
      ev_timeout_q <= 1'b0;
      rp_link_fail_q <= 1'b0;
    end else begin
      // Window pointers and space
      if (store_first) rp_store_row_q <= rp_next_q[SEQ_W-2:0];
      rp_next_q   <= next_new;
      rp_oldest_q <= oldest_new;
      rp_space_q  <= !unacked_new[SEQ_W-1];

      // Timer and retry count
      if (!timer_run || ack_progress || replay_start || timeout) rp_timer_q <= 16'd0;
      else rp_timer_q <= rp_timer_q + 16'd1;
      if (ack_progress || link_fail) rp_retries_q <= 8'd0;
      else if (timeout) rp_retries_q <= rp_retries_q + 8'd1;

      ev_replay_q <= replay_start;
      ev_timeout_q <= timeout;
      rp_link_fail_q <= link_fail;

      // Read pipeline
      if (rd_restart) begin
        rd0_s1_q <= 1'b0;
        rd1_s1_q <= 1'b0;
        rd0_s2_q <= 1'b0;
        rd1_s2_q <= 1'b0;
        rd1_held_q <= 1'b0;
        out_valid_q <= 1'b0;
      end else begin
        rd0_s1_q   <= rd_issue0;
        rd1_s1_q   <= rd_issue1;
        rd0_s2_q   <= rd0_s1_q;
        rd1_s2_q   <= rd1_s1_q;
        rd1_held_q <= rd1_ready && !out_load;
        if (out_load) out_valid_q <= 1'b1;
        else if (cm_replay_take) out_valid_q <= 1'b0;
      end

      // Replay pointers
      if (replay_start) begin
        rp_active_q <= 1'b1;
        rp_rd_seq_q <= oldest_new;
        rp_head_q   <= oldest_new;
        rp_owned_q  <= 2'd0;
      end else if (all_acked) begin
        rp_active_q <= 1'b0;
        rp_rd_seq_q <= oldest_new;
        rp_head_q   <= oldest_new;
        rp_owned_q  <= 2'd0;
      end else if (ack_skip) begin
        rp_rd_seq_q <= oldest_new;
        rp_head_q   <= oldest_new;
        rp_owned_q  <= 2'd0;
      end else begin
        if (rd_issue0) rp_rd_seq_q <= rp_rd_seq_q + {{(SEQ_W - 1) {1'b0}}, 1'b1};
        if (cm_replay_take) rp_head_q <= rp_head_q + {{(SEQ_W - 1) {1'b0}}, 1'b1};
        rp_owned_q <= rp_owned_q + {1'b0, rd_issue0} - {1'b0, cm_replay_take};
        if (rp_active_q && !more_to_read && (rp_owned_q == 2'd0)) rp_active_q <= 1'b0;
      end
    end
  end

  assign rp_next_seq = rp_next_q;
  assign rp_space = rp_space_q;
  assign rp_replay_valid = out_valid_q;
  assign rp_replay_data = {out_beat1_q, out_beat0_q};
  assign rp_replay_seq = rp_head_q;
  assign rp_replay_active = rp_active_q;
  assign ev_replay = ev_replay_q;
  assign ev_timeout = ev_timeout_q;
  assign rp_link_fail = rp_link_fail_q;

endmodule
