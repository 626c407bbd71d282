// Replay engine checker

module tbl_replay_chk (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire cm_store_valid,
    input wire cm_store_beat,
    input wire [1023:0] cm_store_data,
    input wire cm_replay_take,
    input wire rp_space,
    input wire rp_replay_valid,
    input wire [9:0] rp_replay_seq,
    input wire [2047:0] rp_replay_data,
    input wire rp_replay_active,
    input wire [9:0] rp_oldest_q,
    input wire [9:0] rp_next_q,
    input wire [9:0] rp_rd_seq_q,
    input wire [9:0] rp_head_q,
    input wire [1:0] rp_owned_q,
    input wire rd_restart,
    input wire rd_issue0,
    input wire rd_issue1,
    input wire rd0_s2_q,
    input wire rd1_s2_q,
    input wire rd1_held_q,
    input wire ev_replay,
    input wire ev_timeout,
    input wire rp_link_fail,
    input wire nak_start,
    input wire replay_start
);

  // Count failures, so a testbench can fold them into its own result
  int failures = 0;

  task automatic fail(input string name);
    failures++;
    $error("%m: %s", name);
  endtask

  wire [9:0] unacked = rp_next_q - rp_oldest_q;
  wire [9:0] rd_offset = rp_rd_seq_q - rp_oldest_q;
  wire [9:0] replay_offset = rp_replay_seq - rp_oldest_q;
  wire [9:0] owned_span = rp_rd_seq_q - rp_head_q;

  // Occupancy and sequence window
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) unacked <= 10'd512)
  else fail("a_occupancy");
  a_space :
  assert property (@(posedge clk) disable iff (!rst_n) rp_space == (unacked < 10'd512))
  else fail("a_space");
  a_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) rp_replay_active |-> rd_offset <= unacked)
  else fail("a_read_in_window");
  a_replay_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_replay_valid |-> rp_replay_active && replay_offset < unacked)
  else fail("a_replay_in_window");

  // Prefetched flit held until taken or restarted
  wire [2057:0] replay_offer = {rp_replay_seq, rp_replay_data};

  a_replay_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_replay_valid && !cm_replay_take && !rd_restart && !lc_flush |=>
      rp_replay_valid && $stable(
      replay_offer
  ))
  else fail("a_replay_hold");
  a_replay_stored_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_replay_valid |-> rp_replay_data[17:8] == rp_replay_seq && rp_replay_data[2:0] == 3'd1)
  else fail("a_replay_stored_seq");
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cm_replay_take |-> rp_replay_valid)
  else fail("a_take_valid");

  // Read-ahead bound, and no read data lands on a beat still held on the RAM output
  a_owned_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_owned_q <= 2'd2 && owned_span == 10'(rp_owned_q))
  else fail("a_owned_span");
  a_offer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rp_replay_valid |-> rp_owned_q != 2'd0)
  else fail("a_offer_owned");
  a_held_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd1_held_q |-> rp_replay_valid && !rd0_s2_q && !rd1_s2_q)
  else fail("a_held_safe");

  // One RAM access a cycle, beat 1 right after beat 0, and no new flit stored during a replay
  a_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((cm_store_valid && !lc_flush) && (rd_issue0 || rd_issue1)) && !(rd_issue0 && rd_issue1))
  else fail("a_port");
  a_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_issue0 && !lc_flush |=> rd_issue1 || rd_restart || lc_flush)
  else fail("a_beat1_follows");
  a_no_store_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) cm_store_valid && !cm_store_beat |-> !$past(
      rp_replay_active
  ))
  else fail("a_no_store_in_replay");
  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_store_valid && !cm_store_beat && !lc_flush |-> unacked < 10'd512)
  else fail("a_store_room");

  // Events are single-cycle pulses
  a_fail_is_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) rp_link_fail |-> ev_timeout && !ev_replay)
  else fail("a_fail_is_timeout");
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_flush |=> unacked == 10'd0 && !rp_replay_active && !rp_replay_valid)
  else fail("a_flush_empties");

  // Keep a 32-bit fold of every stored beat, by sequence number
  function automatic [31:0] fold(input [1023:0] beat);
    fold = 32'd0;
    for (int w = 0; w < 32; w++) fold = fold ^ beat[32*w+:32];
  endfunction

  logic [31:0] copy0  [512];
  logic [31:0] copy1  [512];
  logic [ 8:0] newest;

  always_ff @(posedge clk) begin
    if (cm_store_valid && !lc_flush) begin
      if (!cm_store_beat) begin
        copy0[rp_next_q[8:0]] <= fold(cm_store_data);
        newest <= rp_next_q[8:0];
      end else begin
        copy1[newest] <= fold(cm_store_data);
      end
    end
  end

  // The flit on offer is the one stored under its sequence number
  a_replay_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rp_replay_valid |-> fold(
      rp_replay_data[1023:0]
  ) == copy0[rp_replay_seq[8:0]] && fold(
      rp_replay_data[2047:1024]
  ) == copy1[rp_replay_seq[8:0]])
  else fail("a_replay_copy");

  // Flits of one pass are taken in sequence order, none skipped or repeated
  logic taken;
  logic [9:0] last_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else if (rd_restart || lc_flush) begin
      taken <= 1'b0;
    end else if (cm_replay_take) begin
      taken <= 1'b1;
      last_taken <= rp_replay_seq;
    end
  end

  a_replay_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_replay_valid && taken |-> rp_replay_seq == 10'(last_taken + 10'd1))
  else fail("a_replay_in_order");

  // Count NAKs taken, timeouts, and replays started again while one runs
  longint unsigned cover_nak = 0;
  longint unsigned cover_timeout = 0;
  longint unsigned cover_restart = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (nak_start) cover_nak <= cover_nak + 1;
      if (ev_timeout) cover_timeout <= cover_timeout + 1;
      if (replay_start && rp_replay_active) cover_restart <= cover_restart + 1;
    end
  end

  final
    $display(
        "COVER %m: %0d NAKs, %0d replay timeouts, %0d replays restarted",
        cover_nak,
        cover_timeout,
        cover_restart
    );

endmodule

bind tbl_replay tbl_replay_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lc_flush        (lc_flush),
    .cm_store_valid  (cm_store_valid),
    .cm_store_beat   (cm_store_beat),
    .cm_store_data   (cm_store_data),
    .cm_replay_take  (cm_replay_take),
    .rp_space        (rp_space),
    .rp_replay_valid (rp_replay_valid),
    .rp_replay_seq   (rp_replay_seq),
    .rp_replay_data  (rp_replay_data),
    .rp_replay_active(rp_replay_active),
    .rp_oldest_q     (rp_oldest_q),
    .rp_next_q       (rp_next_q),
    .rp_rd_seq_q     (rp_rd_seq_q),
    .rp_head_q       (rp_head_q),
    .rp_owned_q      (rp_owned_q),
    .rd_restart      (rd_restart),
    .rd_issue0       (rd_issue0),
    .rd_issue1       (rd_issue1),
    .rd0_s2_q        (rd0_s2_q),
    .rd1_s2_q        (rd1_s2_q),
    .rd1_held_q      (rd1_held_q),
    .ev_replay       (ev_replay),
    .ev_timeout      (ev_timeout),
    .rp_link_fail    (rp_link_fail),
    .nak_start       (nak_start),
    .replay_start    (replay_start)
);
