// Link payload slot monitor

module tbl_slot_mon #(
    parameter int NSRC  = 20,
    parameter int NCONS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic lc_up,
    input logic lc_flush,

    // Commit choice
    input logic cm_draw_valid,
    input logic [2:0] cm_draw_type,
    input logic cm_replay_take,
    input logic pk_flit_valid,
    input logic pk_flit_ready,
    input logic [29:0] pk_flit_kinds,
    input logic rp_space,

    // PCS transmit
    input logic pcs_tx_valid,
    input logic pcs_tx_ready,
    input logic pcs_tx_sof,

    // Packer state
    input logic align_emit,
    input logic [NSRC-1:0] desc_head_valid,
    input logic [NSRC-1:0] desc_next_valid,
    input logic [NSRC-1:0] desc_next2_valid,
    input logic [NSRC-1:0] arb_popped,
    input logic [NSRC-1:0] arb_ok,
    input logic arb_room,
    input logic [1:0] arb_gnt,
    input logic rp_replay_active,

    // Aligner stages
    input logic gq_have,
    input logic fetch_go,
    input logic fetch_b_want,
    input logic fetch_b_valid,
    input logic fetch_c_want,
    input logic fetch_c_valid,
    input logic fetch_valid_q,
    input logic pack_take,

    // Receive buffer and credit loop
    input logic [16*13-1:0] rb_occ,
    input logic [13:0] rb_occ_shared,
    input logic [NCONS-1:0] cn_free_valid,
    input logic [NCONS*3-1:0] cn_free_vc,
    input logic [NCONS-1:0] cn_free_pool,
    input logic [NCONS*5-1:0] cn_free_cnt,
    input logic [12:0] trk_return[16]
);

  localparam int SLOTS = 15;
  localparam int FIFO_DEPTH = 8;
  localparam logic [2:0] FT_DATA = 3'd1;
  localparam logic [2:0] FT_CREDIT = 3'd2;
  localparam logic [2:0] FT_SYNC = 3'd3;
  localparam logic [2:0] FT_INIT = 3'd4;

  typedef enum logic [1:0] {
    CLASS_IDLE,
    CLASS_NEW,
    CLASS_REPLAYED,
    CLASS_CONTROL
  } flit_class_e;

  typedef enum logic [1:0] {
    CAUSE_REPLAY_FULL,
    CAUSE_CREDIT,
    CAUSE_NO_MSG
  } empty_cause_e;

  // Stage that was empty or stalled while a whole message was offered
  typedef enum logic [2:0] {
    STAGE_LINK,
    STAGE_COMMIT,
    STAGE_EMIT,
    STAGE_PACK,
    STAGE_FETCH,
    STAGE_LEAD,
    STAGE_GRANT,
    STAGE_CLOSE
  } wait_stage_e;

  typedef struct packed {
    flit_class_e  flit_class;
    logic [3:0]   msg_slots;
    empty_cause_e cause;
    logic         pending;
    wait_stage_e  stage;
  } flit_entry_t;

  // Counters read by the testbench
  longint unsigned flits;
  longint unsigned slots_msg;
  longint unsigned slots_no_msg;
  longint unsigned slots_credit;
  longint unsigned slots_replay_full;
  longint unsigned slots_replayed;
  longint unsigned slots_control;
  longint unsigned peak_shared;
  longint unsigned peak_vc[8];
  longint unsigned vc_occ[8];
  longint unsigned freed[8][2];
  longint unsigned returned[8][2];

  // Part of slots_no_msg sent while a whole message or a packed flit was in
  // fact waiting, held back by link-down, a replay round or the packer latency
  longint unsigned slots_no_msg_pending;

  // The same slots by the stage that was empty or stalled when the flit was drawn
  // or closed
  longint unsigned slots_wait[8];

  // Cycles of the packer pipeline while a whole message was offered
  longint unsigned cyc_offered;
  longint unsigned cyc_no_room;
  longint unsigned cyc_grants[3];
  longint unsigned cyc_fetch_rows[4];
  longint unsigned cyc_b_conflict;
  longint unsigned cyc_c_conflict;
  longint unsigned cyc_b_none;
  longint unsigned cyc_c_none;
  longint unsigned cyc_pack_stall;
  longint unsigned cyc_sources[4];
  longint unsigned replay_rounds;

  int failures = 0;

  task automatic fail(input string name);
    failures++;
    $error("%m: %s", name);
  endtask

  // Rebuild the message each source offers the arbiter, as its registered levels see it
  logic [NSRC-1:0] head_seen_q, next_seen_q, next2_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen_q  <= '0;
      next_seen_q  <= '0;
      next2_seen_q <= '0;
    end else if (lc_flush) begin
      head_seen_q  <= '0;
      next_seen_q  <= '0;
      next2_seen_q <= '0;
    end else begin
      head_seen_q  <= desc_head_valid;
      next_seen_q  <= desc_next_valid;
      next2_seen_q <= desc_next2_valid;
    end
  end

  // Follow the grants of the cycle before the last, whose pops the seen bits
  // do not show yet
  logic [NSRC-1:0] popped2_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) popped2_q <= '0;
    else popped2_q <= lc_flush ? '0 : arb_popped;
  end

  logic [NSRC-1:0] offered;
  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      case ({
        popped2_q[s], arb_popped[s]
      })
        2'b00:   offered[s] = head_seen_q[s];
        2'b11:   offered[s] = next2_seen_q[s];
        default: offered[s] = next_seen_q[s];
      endcase
    end
  end

  // Classify an empty slot sent now
  logic msg_queued;
  logic credit_blocked;
  empty_cause_e cause_now;
  assign msg_queued = |offered;
  assign credit_blocked = msg_queued && !(|arb_ok);
  assign cause_now = !rp_space ? CAUSE_REPLAY_FULL : (credit_blocked ? CAUSE_CREDIT : CAUSE_NO_MSG);

  // Walk the packer back from the commit to the first stage that was short
  wait_stage_e stage_now;
  always_comb begin
    if (!lc_up || lc_flush) stage_now = STAGE_LINK;
    else if (pk_flit_valid) stage_now = STAGE_COMMIT;
    else if (align_emit) stage_now = STAGE_EMIT;
    else if (fetch_valid_q && !pack_take) stage_now = STAGE_PACK;
    else if (gq_have) stage_now = STAGE_FETCH;
    else if (!arb_room) stage_now = STAGE_LEAD;
    else stage_now = STAGE_GRANT;
  end

  // Hold the cause at the cycle the aligner closed the flit on offer
  empty_cause_e close_cause_q;
  logic close_pending_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_cause_q   <= CAUSE_NO_MSG;
      close_pending_q <= 1'b0;
    end else if (align_emit) begin
      close_cause_q   <= cause_now;
      close_pending_q <= msg_queued;
    end
  end

  // Count the pipeline's cycles while a message was offered
  int unsigned rows_now, offered_now;
  always_comb begin
    rows_now = fetch_go ? 1 + int'(fetch_b_valid) + int'(fetch_c_valid) : 0;
    offered_now = $countones(offered);
    if (offered_now > 3) offered_now = 3;
  end

  logic replay_active_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_offered <= 0;
      cyc_no_room <= 0;
      cyc_b_conflict <= 0;
      cyc_c_conflict <= 0;
      cyc_b_none <= 0;
      cyc_c_none <= 0;
      cyc_pack_stall <= 0;
      replay_rounds <= 0;
      replay_active_q <= 1'b0;
      for (int k = 0; k < 3; k++) cyc_grants[k] <= 0;
      for (int k = 0; k < 4; k++) cyc_fetch_rows[k] <= 0;
      for (int k = 0; k < 4; k++) cyc_sources[k] <= 0;
    end else begin
      replay_active_q <= rp_replay_active;
      if (rp_replay_active && !replay_active_q) replay_rounds <= replay_rounds + 1;
      if (lc_up && !lc_flush && msg_queued) begin
        cyc_offered <= cyc_offered + 1;
        if (!arb_room) cyc_no_room <= cyc_no_room + 1;
        cyc_grants[$countones(arb_gnt)] <= cyc_grants[$countones(arb_gnt)] + 1;
        cyc_fetch_rows[rows_now] <= cyc_fetch_rows[rows_now] + 1;
        cyc_sources[offered_now] <= cyc_sources[offered_now] + 1;
        if (fetch_go && fetch_b_want && !fetch_b_valid) cyc_b_conflict <= cyc_b_conflict + 1;
        if (fetch_go && fetch_b_valid && fetch_c_want && !fetch_c_valid)
          cyc_c_conflict <= cyc_c_conflict + 1;
        if (fetch_go && !fetch_b_want) cyc_b_none <= cyc_b_none + 1;
        if (fetch_go && fetch_b_valid && !fetch_c_want) cyc_c_none <= cyc_c_none + 1;
        if (fetch_valid_q && !pack_take) cyc_pack_stall <= cyc_pack_stall + 1;
      end
    end
  end

  // Count the message slots of a new data flit
  logic [3:0] kinds_used;
  always_comb begin
    kinds_used = '0;
    for (int s = 0; s < SLOTS; s++) if (pk_flit_kinds[2*s+:2] != 2'd0) kinds_used++;
  end

  // Classify the flit at commit
  logic take_new;
  flit_entry_t commit_entry;
  assign take_new = pk_flit_valid && pk_flit_ready;
  always_comb begin
    commit_entry = '{CLASS_IDLE, 4'd0, cause_now, msg_queued || pk_flit_valid, stage_now};
    case (cm_draw_type)
      FT_DATA: begin
        if (cm_replay_take) commit_entry.flit_class = CLASS_REPLAYED;
        else begin
          commit_entry.flit_class = CLASS_NEW;
          commit_entry.msg_slots = kinds_used;
          commit_entry.cause = close_cause_q;
          commit_entry.pending = close_pending_q;
          commit_entry.stage = STAGE_CLOSE;
        end
      end
      FT_CREDIT, FT_SYNC, FT_INIT: commit_entry.flit_class = CLASS_CONTROL;
      default: ;
    endcase
  end

  // Queue classified flits until their second beat leaves
  flit_entry_t fifo[FIFO_DEPTH];
  int unsigned wr_ptr, rd_ptr, fill;
  logic beat1_sent;
  assign beat1_sent = pcs_tx_valid && pcs_tx_ready && !pcs_tx_sof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= 0;
      rd_ptr <= 0;
      fill   <= 0;
    end else begin
      if (cm_draw_valid) begin
        if (fill == FIFO_DEPTH && !beat1_sent) fail("more committed flits than the monitor holds");
        fifo[wr_ptr] <= commit_entry;
        wr_ptr <= (wr_ptr + 1) % FIFO_DEPTH;
      end
      if (beat1_sent) begin
        if (fill == 0) fail("flit sent that was never committed");
        rd_ptr <= (rd_ptr + 1) % FIFO_DEPTH;
      end
      fill <= fill + (cm_draw_valid ? 1 : 0) - ((beat1_sent && fill != 0) ? 1 : 0);
    end
  end

  // Charge the slots of each sent flit
  flit_entry_t sent;
  longint unsigned msg_slots;
  longint unsigned empty_slots;
  assign sent = fifo[rd_ptr];
  assign msg_slots = 64'(sent.msg_slots);
  assign empty_slots = 64'(SLOTS) - msg_slots;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flits <= 0;
      slots_msg <= 0;
      slots_no_msg <= 0;
      slots_credit <= 0;
      slots_replay_full <= 0;
      slots_replayed <= 0;
      slots_control <= 0;
      slots_no_msg_pending <= 0;
      for (int k = 0; k < 8; k++) slots_wait[k] <= 0;
    end else if (beat1_sent && fill != 0) begin
      flits <= flits + 1;
      case (sent.flit_class)
        CLASS_CONTROL:  slots_control <= slots_control + 64'(SLOTS);
        CLASS_REPLAYED: slots_replayed <= slots_replayed + 64'(SLOTS);
        default: begin
          slots_msg <= slots_msg + msg_slots;
          case (sent.cause)
            CAUSE_REPLAY_FULL: slots_replay_full <= slots_replay_full + empty_slots;
            CAUSE_CREDIT: slots_credit <= slots_credit + empty_slots;
            default: begin
              slots_no_msg <= slots_no_msg + empty_slots;
              if (sent.pending) begin
                slots_no_msg_pending   <= slots_no_msg_pending + empty_slots;
                slots_wait[sent.stage] <= slots_wait[sent.stage] + empty_slots;
              end
            end
          endcase
        end
      endcase
    end
  end

  // Receive buffer occupancy and its peaks
  always_comb begin
    for (int v = 0; v < 8; v++) vc_occ[v] = 64'(rb_occ[26*v+:13]) + 64'(rb_occ[26*v+13+:13]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_shared <= 0;
      for (int v = 0; v < 8; v++) peak_vc[v] <= 0;
    end else begin
      if (64'(rb_occ_shared) > peak_shared) peak_shared <= 64'(rb_occ_shared);
      for (int v = 0; v < 8; v++) if (vc_occ[v] > peak_vc[v]) peak_vc[v] <= vc_occ[v];
    end
  end

  // Frees and returns since the link last came up
  logic lc_up_q;
  logic link_came_up;
  assign link_came_up = lc_up && !lc_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lc_up_q <= 1'b0;
    else lc_up_q <= lc_up;
  end

  longint unsigned freed_now[8][2];
  longint unsigned returned_now[8][2];
  always_comb begin
    for (int v = 0; v < 8; v++) begin
      for (int p = 0; p < 2; p++) begin
        freed_now[v][p] = 0;
        for (int c = 0; c < NCONS; c++) begin
          if (cn_free_valid[c] && cn_free_vc[3*c+:3] == 3'(v) && cn_free_pool[c] == 1'(p))
            freed_now[v][p] += 64'(cn_free_cnt[5*c+:5]);
        end
        returned_now[v][p] = lc_flush ? 0 : 64'(trk_return[2*v+p]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < 8; v++) begin
        for (int p = 0; p < 2; p++) begin
          freed[v][p] <= 0;
          returned[v][p] <= 0;
        end
      end
    end else begin
      for (int v = 0; v < 8; v++) begin
        for (int p = 0; p < 2; p++) begin
          freed[v][p] <= (link_came_up ? 0 : freed[v][p]) + freed_now[v][p];
          returned[v][p] <= (link_came_up ? 0 : returned[v][p]) + returned_now[v][p];
        end
      end
    end
  end

  // Every sent payload slot is charged exactly once
  longint unsigned slots_charged;
  assign slots_charged = slots_msg + slots_no_msg + slots_credit + slots_replay_full +
      slots_replayed + slots_control;

  // Every held-back slot is charged to one stage
  longint unsigned slots_wait_sum;
  always_comb begin
    slots_wait_sum = 0;
    for (int k = 0; k < 8; k++) slots_wait_sum += slots_wait[k];
  end

  a_wait_sum :
  assert property (@(posedge clk) slots_wait_sum == slots_no_msg_pending)
  else fail("a_wait_sum");

  // Print the run's totals by cause and by packer stage
  function automatic string share(longint unsigned part, longint unsigned whole);
    return $sformatf("%0.2f%%", (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole));
  endfunction

  longint unsigned total;
  assign total = 64'(SLOTS) * flits;

  final begin
    $display(
        "%m: %0d flits, %0d payload slots: messages %0d (%s), replayed flits %0d (%s), control flits %0d (%s), idle with a message waiting %0d (%s), no message %0d (%s), credits %0d (%s), replay window full %0d (%s), %0d replay rounds",
        flits, total, slots_msg, share(slots_msg, total), slots_replayed, share(
        slots_replayed, total), slots_control, share(slots_control, total), slots_no_msg_pending,
        share(slots_no_msg_pending, total), slots_no_msg - slots_no_msg_pending, share(
        slots_no_msg - slots_no_msg_pending, total), slots_credit, share(slots_credit, total),
        slots_replay_full, share(slots_replay_full, total), replay_rounds);
    $display(
        "%m: slots with a message waiting by stage: link down %0d, commit or replay %0d, emit %0d, pack %0d, fetch %0d, grant lead %0d, grant %0d, idle close %0d",
        slots_wait[STAGE_LINK], slots_wait[STAGE_COMMIT], slots_wait[STAGE_EMIT],
        slots_wait[STAGE_PACK], slots_wait[STAGE_FETCH], slots_wait[STAGE_LEAD],
        slots_wait[STAGE_GRANT], slots_wait[STAGE_CLOSE]);
    $display(
        "%m: %0d cycles with a message offered: no grant room %0d, grants 0/1/2 %0d/%0d/%0d, rows fetched 0/1/2/3 %0d/%0d/%0d/%0d, row B bank conflict %0d, row B none %0d, row C bank conflict %0d, row C none %0d, pack stall %0d, sources offering 1/2/3+ %0d/%0d/%0d",
        cyc_offered, cyc_no_room, cyc_grants[0], cyc_grants[1], cyc_grants[2], cyc_fetch_rows[0],
        cyc_fetch_rows[1], cyc_fetch_rows[2], cyc_fetch_rows[3], cyc_b_conflict, cyc_b_none,
        cyc_c_conflict, cyc_c_none, cyc_pack_stall, cyc_sources[1], cyc_sources[2], cyc_sources[3]);
  end

  a_slots_sum :
  assert property (@(posedge clk) slots_charged == 64'(SLOTS) * flits)
  else fail("a_slots_sum");

  a_data_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_draw_valid && cm_draw_type == FT_DATA |-> cm_replay_take || take_new)
  else fail("a_data_source");

endmodule

bind tbl_link tbl_slot_mon #(
    .NSRC (NSRC),
    .NCONS(NCONS)
) u_slot_mon (
    .clk             (clk),
    .rst_n           (rst_n),
    .lc_up           (lc_up),
    .lc_flush        (lc_flush),
    .cm_draw_valid   (cm_draw_valid),
    .cm_draw_type    (cm_draw_type),
    .cm_replay_take  (cm_replay_take),
    .pk_flit_valid   (pk_flit_valid),
    .pk_flit_ready   (pk_flit_ready),
    .pk_flit_kinds   (pk_flit_kinds),
    .rp_space        (rp_space),
    .pcs_tx_valid    (pcs_tx_valid),
    .pcs_tx_ready    (pcs_tx_ready),
    .pcs_tx_sof      (pcs_tx_sof),
    .align_emit      (u_tx_packer.u_align.emit),
    .desc_head_valid (u_tx_packer.desc_head_valid),
    .desc_next_valid (u_tx_packer.desc_next_valid),
    .desc_next2_valid(u_tx_packer.desc_next2_valid),
    .arb_popped      (u_tx_packer.u_arb.popped_q),
    .arb_ok          (u_tx_packer.u_arb.ok1),
    .arb_room        (u_tx_packer.grant_room),
    .arb_gnt         (u_tx_packer.gnt_valid),
    .rp_replay_active(rp_replay_active),
    .gq_have         (u_tx_packer.u_align.have0),
    .fetch_go        (u_tx_packer.u_align.fetch_go),
    .fetch_b_want    (u_tx_packer.u_align.b_want),
    .fetch_b_valid   (u_tx_packer.u_align.b_valid),
    .fetch_c_want    (u_tx_packer.u_align.c_want),
    .fetch_c_valid   (u_tx_packer.u_align.c_valid),
    .fetch_valid_q   (u_tx_packer.u_align.fetch_valid_q),
    .pack_take       (u_tx_packer.u_align.pack_take),
    .rb_occ          (u_rxbuf.rb_occ),
    .rb_occ_shared   (u_rxbuf.rb_occ_shared),
    .cn_free_valid   (cn_free_valid),
    .cn_free_vc      (cn_free_vc),
    .cn_free_pool    (cn_free_pool),
    .cn_free_cnt     (cn_free_cnt),
    .trk_return      (u_credit_trk.tk_return)
);
