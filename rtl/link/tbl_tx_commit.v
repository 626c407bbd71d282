// Transmit commit stage

module tbl_tx_commit (
    input wire clk,
    input wire rst_n,
    input wire lc_up,
    input wire lc_send_init,
    input wire lc_init_ack,
    input wire lc_flush,
    input wire pk_flit_valid,
    output wire pk_flit_ready,
    input wire [2047:0] pk_flit_data,
    input wire [29:0] pk_flit_kinds,
    input wire rp_replay_valid,
    input wire [2047:0] rp_replay_data,
    input wire [9:0] rp_replay_seq,
    input wire rp_replay_active,
    output wire cm_replay_take,
    input wire [9:0] rp_next_seq,
    input wire rp_space,
    output wire cm_store_valid,
    output wire cm_store_beat,
    output wire [1023:0] cm_store_data,
    input wire [25:0] cr_slot0_cu,
    input wire cr_credit_due,
    input wire [127:0] cr_credit_payload,
    input wire cr_sync_due,
    input wire [207:0] cr_sync_cnt,
    output wire cm_draw_valid,
    output wire [2:0] cm_draw_type,
    input wire [9:0] rx_ack_seq,
    input wire rx_nak_pending,
    output wire cm_nak_sent,
    output wire pcs_tx_valid,
    input wire pcs_tx_ready,
    output wire pcs_tx_sof,
    output wire [1023:0] pcs_tx_data
);

  // The shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Three flits in flight cover the commit-to-pop loop at one flit per two beats
  localparam integer ENTRIES = 3;
  localparam [1:0] FILL_MAX = 2'd3;
  localparam [ENTRIES-1:0] FIRST_ENTRY = 1;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [31:0] INIT_RES_LANE = TBL_RES_SLOTS;
  localparam [31:0] INIT_SHARED_LANE = TBL_SHARED_SLOTS;

  integer i;

  // Commit slot
  reg [1:0] cm_fill_q;
  reg cm_commit_last_q;
  wire cm_go = (cm_fill_q != FILL_MAX) && !cm_commit_last_q && !lc_flush;

  // Choose the flit
  wire pick_init = lc_send_init;
  wire pick_replay = !pick_init && rp_replay_valid;
  wire pick_sync = !pick_init && !rp_replay_valid && cr_sync_due;
  wire pick_credit = !pick_init && !rp_replay_valid && !cr_sync_due && cr_credit_due;
  wire data_open = !pick_init && !rp_replay_valid && !cr_sync_due && !cr_credit_due &&
      rp_space && !rp_replay_active;
  wire pick_data = data_open && pk_flit_valid;

  reg [2:0] flit_type;
  always @* begin
    if (pick_init) flit_type = TBL_FT_INIT;
    else if (pick_replay || pick_data) flit_type = TBL_FT_DATA;
    else if (pick_sync) flit_type = TBL_FT_SYNC;
    else if (pick_credit) flit_type = TBL_FT_CREDIT;
    else flit_type = TBL_FT_IDLE;
  end

  wire carries_ack = !pick_init && !pick_sync;
  wire carries_cu = pick_replay || pick_data || (flit_type == TBL_FT_IDLE);
  wire nak_bit = carries_ack && rx_nak_pending;

  // Handshakes in the commit cycle
  assign pk_flit_ready = cm_go && data_open;
  assign cm_replay_take = cm_go && pick_replay;
  assign cm_draw_valid = cm_go;
  assign cm_draw_type = flit_type;
  assign cm_nak_sent = cm_go && nak_bit;

  // Build slot 0
  reg [127:0] slot0;
  always @* begin
    slot0 = {128{1'b0}};
    slot0[TBL_S0_TYPE_LSB+:TBL_S0_TYPE_W] = flit_type;
    slot0[TBL_S0_LINKUP] = lc_up;
    slot0[TBL_S0_INIT_ACK] = pick_init && lc_init_ack;
    slot0[TBL_S0_NAK] = nak_bit;
    if (pick_replay) begin
      slot0[TBL_S0_SEQ_LSB+:TBL_SEQ_W] = rp_replay_seq;
      slot0[TBL_S0_KIND_LSB+:TBL_S0_KIND_W] = rp_replay_data[TBL_S0_KIND_LSB+:TBL_S0_KIND_W];
    end else if (pick_data) begin
      slot0[TBL_S0_SEQ_LSB+:TBL_SEQ_W] = rp_next_seq;
      slot0[TBL_S0_KIND_LSB+:TBL_S0_KIND_W] = pk_flit_kinds;
    end
    if (carries_ack) slot0[TBL_S0_ACK_LSB+:TBL_SEQ_W] = rx_ack_seq;
    if (carries_cu) slot0[TBL_S0_CU0_LSB+:2*TBL_CU_W] = cr_slot0_cu;
  end

  // Build control payload in slots 1 and 2
  reg [255:0] ctrl_payload;
  always @* begin
    ctrl_payload = {256{1'b0}};
    if (pick_init) begin
      for (i = 0; i < TBL_NUM_VC; i = i + 1)
      ctrl_payload[TBL_LANE_W*i+:TBL_LANE_W] = INIT_RES_LANE[TBL_LANE_W-1:0];
      ctrl_payload[TBL_SLOT_W+:TBL_LANE_W] = INIT_SHARED_LANE[TBL_LANE_W-1:0];
    end else if (pick_sync) begin
      for (i = 0; i < TBL_NUM_POOL_CNT; i = i + 1)
      ctrl_payload[TBL_LANE_W*i+:TBL_LANE_W] = {3'b000, cr_sync_cnt[TBL_CNT_W*i+:TBL_CNT_W]};
    end else if (pick_credit) begin
      ctrl_payload[0+:TBL_SLOT_W] = cr_credit_payload;
    end
  end

  // Select the payload slots
  reg [TBL_FLIT_W-1:TBL_SLOT_W] payload;
  always @* begin
    if (pick_replay) payload = rp_replay_data[TBL_FLIT_W-1:TBL_SLOT_W];
    else if (pick_data) payload = pk_flit_data[TBL_FLIT_W-1:TBL_SLOT_W];
    else payload = {{(TBL_FLIT_W - 3 * TBL_SLOT_W) {1'b0}}, ctrl_payload};
  end

  wire [TBL_FLIT_W-1:0] flit_new = {payload, slot0};

  // Slot 0 of a source flit and the stored slot 0 beyond its kinds are rebuilt here
  wire unused_source_bits = ^{
    pk_flit_data[TBL_SLOT_W-1:0],
    rp_replay_data[TBL_SLOT_W-1:TBL_S0_KIND_LSB+TBL_S0_KIND_W],
    rp_replay_data[TBL_S0_KIND_LSB-1:0]
  };

  // Flit entries, written at commit and sent in order, with one-hot pointers
  reg [TBL_BEAT_W-1:0] ent_beat0_q[0:ENTRIES-1];
  reg [TBL_BEAT_W-1:0] ent_beat1_q[0:ENTRIES-1];
  reg [TBL_CRC_W-1:0] ent_crc_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] ent_done_q;
  reg [ENTRIES-1:0] wr_sel_q;
  reg [ENTRIES-1:0] crc_sel_q;
  reg [ENTRIES-1:0] rd_sel_q;

  // CRC stages and store beats follow the commit by one and two cycles
  reg crc0_s1;
  reg crc1_s2;
  reg store0_s1;
  reg store1_s2;
  reg [TBL_CRC_W-1:0] crc0_q;

  // Read the entries under the CRC and output pointers
  reg [TBL_BEAT_W-1:0] crc_beat0;
  reg [TBL_BEAT_W-1:0] crc_beat1;
  reg [TBL_BEAT_W-1:0] rd_beat0;
  reg [TBL_BEAT_W-1:0] rd_beat1;
  reg [TBL_CRC_W-1:0] rd_crc;
  always @* begin
    crc_beat0 = {TBL_BEAT_W{1'b0}};
    crc_beat1 = {TBL_BEAT_W{1'b0}};
    rd_beat0 = {TBL_BEAT_W{1'b0}};
    rd_beat1 = {TBL_BEAT_W{1'b0}};
    rd_crc = {TBL_CRC_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      crc_beat0 = crc_beat0 | ({TBL_BEAT_W{crc_sel_q[i]}} & ent_beat0_q[i]);
      crc_beat1 = crc_beat1 | ({TBL_BEAT_W{crc_sel_q[i]}} & ent_beat1_q[i]);
      rd_beat0 = rd_beat0 | ({TBL_BEAT_W{rd_sel_q[i]}} & ent_beat0_q[i]);
      rd_beat1 = rd_beat1 | ({TBL_BEAT_W{rd_sel_q[i]}} & ent_beat1_q[i]);
      rd_crc = rd_crc | ({TBL_CRC_W{rd_sel_q[i]}} & ent_crc_q[i]);
    end
  end

  wire [TBL_CRC_W-1:0] crc0_out;
  wire [TBL_CRC_W-1:0] crc1_out;

  tbl_crc32_step u_crc_beat0 (
      .crc_in (CRC_INIT),
      .data   (crc_beat0),
      .crc_out(crc0_out)
  );

  tbl_crc32_step u_crc_beat1 (
      .crc_in (crc0_q),
      .data   (crc_beat1),
      .crc_out(crc1_out)
  );

  // Write the committed flit
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (cm_go && wr_sel_q[i]) begin
        ent_beat0_q[i] <= flit_new[TBL_BEAT_W-1:0];
        ent_beat1_q[i] <= flit_new[TBL_FLIT_W-1:TBL_BEAT_W];
      end
      if (crc1_s2 && crc_sel_q[i]) ent_crc_q[i] <= ~crc1_out;
    end
    if (crc0_s1) crc0_q <= crc0_out;
  end

  // Store new data flits in the replay buffer
  assign cm_store_valid = (store0_s1 || store1_s2) && !lc_flush;
  assign cm_store_beat  = store1_s2;
  assign cm_store_data  = store1_s2 ? crc_beat1 : crc_beat0;

  // Output register and beat pop
  reg out_valid_q;
  reg out_sof_q;
  reg [TBL_BEAT_W-1:0] out_data_q;
  reg rd_beat_q;

  wire out_load = |(ent_done_q & rd_sel_q) && (!out_valid_q || pcs_tx_ready);
  wire out_pop_flit = out_load && rd_beat_q;

  // The CRC field of a stored entry is zero, so the CRC is ORed in
  wire [TBL_BEAT_W-1:0] rd_crc_field = {
    {(TBL_BEAT_W - TBL_S0_CRC_LSB - TBL_CRC_W) {1'b0}}, rd_crc, {TBL_S0_CRC_LSB{1'b0}}
  };
  wire [TBL_BEAT_W-1:0] rd_beat0_crc = rd_beat0 | rd_crc_field;

  always @(posedge clk) begin
    if (out_load) out_data_q <= rd_beat_q ? rd_beat1 : rd_beat0_crc;
  end

  assign pcs_tx_valid = out_valid_q;
  assign pcs_tx_sof   = out_sof_q;
  assign pcs_tx_data  = out_data_q;

  // Pointers, stage flags and fill count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Resetting the spacing flag to one keeps every draw and ready low while in reset
      cm_fill_q <= 2'd0;
      cm_commit_last_q <= 1'b1;
      wr_sel_q <= FIRST_ENTRY;
      crc_sel_q <= FIRST_ENTRY;
      rd_sel_q <= FIRST_ENTRY;
      crc0_s1 <= 1'b0;
      crc1_s2 <= 1'b0;
      store0_s1 <= 1'b0;
      store1_s2 <= 1'b0;
      ent_done_q <= {ENTRIES{1'b0}};
      out_valid_q <= 1'b0;
      out_sof_q <= 1'b0;
      rd_beat_q <= 1'b0;
    end else begin
      cm_commit_last_q <= cm_go;
      cm_fill_q <= cm_fill_q + {1'b0, cm_go} - {1'b0, out_pop_flit};

      if (cm_go) wr_sel_q <= {wr_sel_q[ENTRIES-2:0], wr_sel_q[ENTRIES-1]};
      crc0_s1   <= cm_go;
      crc1_s2   <= crc0_s1;

      // A flush drops stores that have not reached the replay buffer
      store0_s1 <= cm_go && pick_data;
      store1_s2 <= store0_s1 && !lc_flush;

      if (crc1_s2) crc_sel_q <= {crc_sel_q[ENTRIES-2:0], crc_sel_q[ENTRIES-1]};

      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (crc1_s2 && crc_sel_q[i]) ent_done_q[i] <= 1'b1;
        else if (out_pop_flit && rd_sel_q[i]) ent_done_q[i] <= 1'b0;
      end

      if (out_load) begin
        out_valid_q <= 1'b1;
        out_sof_q   <= !rd_beat_q;
        rd_beat_q   <= !rd_beat_q;
      end else if (pcs_tx_ready) begin
        out_valid_q <= 1'b0;
        out_sof_q   <= 1'b0;
      end
      if (out_pop_flit) rd_sel_q <= {rd_sel_q[ENTRIES-2:0], rd_sel_q[ENTRIES-1]};
    end
  end

endmodule
