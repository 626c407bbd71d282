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

  typedef struct packed {
    flit_class_e  flit_class;
    logic [3:0]   msg_slots;
    empty_cause_e cause;
    logic         pending;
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
    commit_entry = '{CLASS_IDLE, 4'd0, cause_now, msg_queued || pk_flit_valid};
    case (cm_draw_type)
      FT_DATA: begin
        if (cm_replay_take) commit_entry.flit_class = CLASS_REPLAYED;
        else begin
          commit_entry.flit_class = CLASS_NEW;
          commit_entry.msg_slots = kinds_used;
          commit_entry.cause = close_cause_q;
          commit_entry.pending = close_pending_q;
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
              if (sent.pending) slots_no_msg_pending <= slots_no_msg_pending + empty_slots;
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
    .rb_occ          (u_rxbuf.rb_occ),
    .rb_occ_shared   (u_rxbuf.rb_occ_shared),
    .cn_free_valid   (cn_free_valid),
    .cn_free_vc      (cn_free_vc),
    .cn_free_pool    (cn_free_pool),
    .cn_free_cnt     (cn_free_cnt),
    .trk_return      (u_credit_trk.tk_return)
);
