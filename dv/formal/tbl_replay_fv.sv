// Replay proof harness

module tbl_replay_fv #(
    parameter integer SEQ_W  = 6,
    parameter integer BEAT_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire [15:0] cfg_replay_timeout,
    input wire [7:0] cfg_retry_limit,
    input wire store_valid,
    input wire store_beat,
    input wire [BEAT_W-1:0] store_data,
    input wire ack_valid,
    input wire [SEQ_W-1:0] ack_seq,
    input wire nak,
    input wire take
);

  localparam integer FLITS = 1 << (SEQ_W - 1);
  localparam integer IW = SEQ_W - 1;

  integer s;

  // Hold reset for the first cycle only
  reg start_q = 1'b1;
  always @(posedge clk) start_q <= 1'b0;

  always @(*) assume (rst_n == !start_q);

  // Replay engine under proof
  wire [SEQ_W-1:0] next_seq;
  wire space;
  wire replay_valid;
  wire [2*BEAT_W-1:0] replay_data;
  wire [SEQ_W-1:0] replay_seq;
  wire replay_active;
  wire ev_replay;
  wire ev_timeout;
  wire link_fail;

  tbl_replay #(
      .SEQ_W (SEQ_W),
      .BEAT_W(BEAT_W)
  ) u_rp (
      .clk               (clk),
      .rst_n             (rst_n),
      .lc_up             (lc_up),
      .lc_flush          (1'b0),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retry_limit   (cfg_retry_limit),
      .cm_store_valid    (store_valid),
      .cm_store_beat     (store_beat),
      .cm_store_data     (store_data),
      .rp_next_seq       (next_seq),
      .rp_space          (space),
      .pr_ack_valid      (ack_valid),
      .pr_ack_seq        (ack_seq),
      .pr_nak            (nak),
      .rp_replay_valid   (replay_valid),
      .rp_replay_data    (replay_data),
      .rp_replay_seq     (replay_seq),
      .rp_replay_active  (replay_active),
      .cm_replay_take    (take),
      .ev_replay         (ev_replay),
      .ev_timeout        (ev_timeout),
      .rp_link_fail      (link_fail)
  );

  // Store the two beats of a flit on back-to-back cycles, a new flit only
  // while there is room and no replay ran in the cycle before, and take a
  // replayed flit only when one is offered
  reg  beat1_due_q;
  reg  active_last_q;
  wire store_first = store_valid && !store_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_due_q   <= 1'b0;
      active_last_q <= 1'b0;
    end else begin
      beat1_due_q   <= store_first;
      active_last_q <= replay_active;
    end
  end

  always @(*) begin
    assume (store_valid == (store_first || beat1_due_q));
    if (beat1_due_q) assume (store_beat);
    if (store_first) assume (space && !active_last_q);
    if (take) assume (replay_valid);
  end

  // Keep a copy of every stored flit, by sequence number
  reg [BEAT_W-1:0] copy0_q[0:FLITS-1];
  reg [BEAT_W-1:0] copy1_q[0:FLITS-1];
  reg [IW-1:0] newest_q;

  always @(posedge clk) begin
    if (store_first) begin
      copy0_q[next_seq[IW-1:0]] <= store_data;
      newest_q <= next_seq[IW-1:0];
    end
    if (beat1_due_q) copy1_q[newest_q] <= store_data;
  end

  // Window of unacked flits, and the place of the flit on offer in it
  wire [SEQ_W-1:0] unacked = u_rp.rp_next_q - u_rp.rp_oldest_q;
  wire [SEQ_W-1:0] offset = replay_seq - u_rp.rp_oldest_q;

  // A flit on offer is the stored flit of its sequence number, inside the
  // window of unacked flits, and the flits of one replay pass are offered in
  // sequence order, one after the other
  reg [SEQ_W-1:0] last_taken_q;
  reg taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else if (u_rp.rd_restart) begin
      taken_q <= 1'b0;
    end else if (take) begin
      taken_q <= 1'b1;
      last_taken_q <= replay_seq;
    end
  end

  always @(*) begin
    if (rst_n && replay_valid) begin
      assert (replay_data == {copy1_q[replay_seq[IW-1:0]], copy0_q[replay_seq[IW-1:0]]});
      assert (replay_active && offset < unacked);
      if (taken_q) assert (replay_seq == SEQ_W'(last_taken_q + 1'b1));
    end

    // A pass ends only once its last unacked flit is taken
    if (rst_n && replay_active && !u_rp.rd_restart && !u_rp.more_to_read && u_rp.rp_owned_q == 2'd0)
      assert (u_rp.rp_head_q == u_rp.rp_next_q);
  end

  // Invariants that make the proof inductive
  wire [SEQ_W-1:0] rd_offset = u_rp.rp_rd_seq_q - u_rp.rp_oldest_q;
  wire [SEQ_W-1:0] head_offset = u_rp.rp_head_q - u_rp.rp_oldest_q;
  wire [SEQ_W-1:0] latest = u_rp.rp_rd_seq_q - 1'b1;
  wire [SEQ_W-1:0] latest_offset = latest - u_rp.rp_oldest_q;
  wire [SEQ_W-1:0] loading = u_rp.rp_head_q + replay_valid;
  wire [SEQ_W-1:0] loading_offset = loading - u_rp.rp_oldest_q;

  function automatic [BEAT_W-1:0] stored(input [SEQ_W-1:0] row);
    if (u_rp.ram_ce_q && u_rp.ram_we_q && u_rp.ram_addr_q == row) stored = u_rp.ram_wdata_q;
    else stored = u_rp.u_ram.g_flops.mem_q[row];
  endfunction

  always @(*) begin
    if (rst_n) begin
      assert (unacked <= FLITS);
      assert (space == (unacked < FLITS));
      assert (u_rp.rp_owned_q <= 2'd2);
      assert (SEQ_W'(u_rp.rp_rd_seq_q - u_rp.rp_head_q) == u_rp.rp_owned_q);
      if (replay_active) assert (rd_offset <= unacked && head_offset <= rd_offset);
      if (!replay_active) assert (u_rp.rp_owned_q == 0 && !replay_valid);
      if (replay_valid) assert (u_rp.rp_owned_q != 0);
      if (u_rp.rd1_held_q) assert (replay_valid && !u_rp.rd0_s2_q && !u_rp.rd1_s2_q);
      if (beat1_due_q) assert (newest_q == IW'(u_rp.rp_next_q - 1'b1));
      if (beat1_due_q) assert (u_rp.rp_store_row_q == newest_q);
      if (taken_q) assert (SEQ_W'(last_taken_q + 1'b1) == u_rp.rp_head_q);

      // Reads in flight carry the flit issued last or the flit offered next
      if (u_rp.rd0_s1_q)
        assert (u_rp.ram_ce_q && !u_rp.ram_we_q && u_rp.ram_addr_q == {latest[IW-1:0], 1'b0});
      if (u_rp.rd1_s1_q)
        assert (u_rp.ram_ce_q && !u_rp.ram_we_q && u_rp.ram_addr_q == {latest[IW-1:0], 1'b1});
      assert (u_rp.rd1_s1_q == u_rp.rd0_s2_q);
      assert (u_rp.rp_owned_q == replay_valid + (u_rp.rd1_s2_q || u_rp.rd1_held_q) +
              (u_rp.rd0_s1_q || u_rp.rd0_s2_q));
      if (u_rp.rd1_s1_q) assert (latest == loading);
      if (u_rp.rd0_s1_q) assert (latest == SEQ_W'(loading + (u_rp.rd1_s2_q || u_rp.rd1_held_q)));
      if (u_rp.rd0_s1_q || u_rp.rd0_s2_q) assert (replay_active && latest_offset < unacked);
      if (u_rp.rd0_s2_q) assert (u_rp.u_ram.g_flops.rdata_q == copy0_q[latest[IW-1:0]]);
      if (u_rp.rd1_s2_q || u_rp.rd1_held_q) begin
        assert (u_rp.u_ram.g_flops.rdata_q == copy1_q[loading[IW-1:0]]);
        assert (u_rp.stage_beat0_q == copy0_q[loading[IW-1:0]]);
        assert (loading_offset < unacked);
      end
      if (u_rp.rd0_s1_q) assert (!u_rp.rd0_s2_q && !u_rp.rd1_s1_q);

      // Rows of the unacked flits hold their copies
      for (s = 0; s < FLITS; s = s + 1) begin
        if ({1'b0, IW'(s - u_rp.rp_oldest_q[IW-1:0])} < unacked) begin
          assert (stored({s[IW-1:0], 1'b0}) == copy0_q[s]);
          if (!(beat1_due_q && newest_q == s)) assert (stored({s[IW-1:0], 1'b1}) == copy1_q[s]);
        end
      end
    end
  end

  // Reach a flit taken twice, once in a pass that a NAK restarted
  reg nak_seen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) nak_seen_q <= 1'b0;
    else if (u_rp.nak_start) nak_seen_q <= 1'b1;
  end

  always @(*) begin
    if (rst_n) cover (nak_seen_q && take && offset == 1 && unacked == 3);
  end

endmodule
