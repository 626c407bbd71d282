// Receive checker

module tbl_rx_check (
    input wire clk,
    input wire rst_n,
    input wire pcs_rx_valid,
    input wire pcs_rx_sof,
    input wire [1023:0] pcs_rx_data,
    input wire lc_rx_open,
    input wire lc_flush,
    output wire rx_flit_good,
    output wire [2:0] rx_flit_type,
    output wire rx_flit_linkup,
    output wire rx_flit_init_ack,
    output wire pr_ack_valid,
    output wire [9:0] pr_ack_seq,
    output wire pr_nak,
    output wire rc_valid,
    output wire [15:0] rc_mask,
    output wire [127:0] rc_cnt,
    output wire rc_sync_valid,
    output wire [207:0] rc_sync_cnt,
    output wire rc_init_valid,
    output wire [103:0] rc_init_res,
    output wire [12:0] rc_init_shared,
    output wire ru_valid,
    output wire ru_beat,
    output wire [1023:0] ru_data,
    output wire [29:0] ru_kinds,
    output wire [9:0] rx_ack_seq,
    output wire rx_nak_pending,
    input wire cm_nak_sent,
    output wire ev_crc,
    output wire ev_seq
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam integer PAYLOAD_W = 2 * TBL_SLOT_W;

  // Register the PCS beat
  reg rx_in_valid_s0;
  reg rx_in_sof_s0;
  reg [TBL_BEAT_W-1:0] rx_in_data_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_in_valid_s0 <= 1'b0;
      rx_in_sof_s0   <= 1'b0;
    end else begin
      rx_in_valid_s0 <= pcs_rx_valid;
      rx_in_sof_s0   <= pcs_rx_sof;
    end
  end

  always @(posedge clk) begin
    if (pcs_rx_valid) rx_in_data_s0 <= pcs_rx_data;
  end

  // Align beats and fold the CRC
  reg rx_b0_valid_s1;
  reg [TBL_BEAT_W-1:0] rx_b0_data_s1;
  reg [TBL_CRC_W-1:0] rx_b0_crc_s1;

  wire rx_take_b0 = rx_in_valid_s0 & rx_in_sof_s0;
  wire rx_take_b1 = rx_in_valid_s0 & ~rx_in_sof_s0 & rx_b0_valid_s1;

  // Zero the CRC bytes of beat 0 before folding it
  wire [TBL_BEAT_W-1:0] rx_b0_crc_data = {
    rx_in_data_s0[TBL_BEAT_W-1:TBL_S0_CRC_LSB+TBL_CRC_W],
    {TBL_CRC_W{1'b0}},
    rx_in_data_s0[TBL_S0_CRC_LSB-1:0]
  };
  wire [TBL_CRC_W-1:0] rx_crc_beat0;
  wire [TBL_CRC_W-1:0] rx_crc_beat1;

  tbl_crc32_step u_crc_beat0 (
      .crc_in (CRC_INIT),
      .data   (rx_b0_crc_data),
      .crc_out(rx_crc_beat0)
  );

  tbl_crc32_step u_crc_beat1 (
      .crc_in (rx_b0_crc_s1),
      .data   (rx_in_data_s0),
      .crc_out(rx_crc_beat1)
  );

  wire rx_crc_match = ((rx_crc_beat1 ^ CRC_INIT) == rx_b0_data_s1[TBL_S0_CRC_LSB+:TBL_CRC_W]);

  // Restart the flit on every sof beat and drop a beat 1 without beat 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_b0_valid_s1 <= 1'b0;
    end else if (rx_take_b0) begin
      rx_b0_valid_s1 <= 1'b1;
    end else if (rx_take_b1) begin
      rx_b0_valid_s1 <= 1'b0;
    end
  end

  // Keep beat 0 here until the edge after the flit stage, which reads it
  always @(posedge clk) begin
    if (rx_take_b0) begin
      rx_b0_data_s1 <= rx_in_data_s0;
      rx_b0_crc_s1  <= rx_crc_beat0;
    end
  end

  // Register the whole flit
  reg rx_flit_valid_s2;
  reg rx_crc_ok_s2;
  reg [TBL_SLOT_W-1:0] rx_slot0_s2;
  reg [PAYLOAD_W-1:0] rx_payload_s2;
  reg [TBL_BEAT_W-1:0] rx_b1_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_flit_valid_s2 <= 1'b0;
    end else begin
      rx_flit_valid_s2 <= rx_take_b1;
    end
  end

  always @(posedge clk) begin
    if (rx_take_b1) begin
      rx_crc_ok_s2  <= rx_crc_match;
      rx_slot0_s2   <= rx_b0_data_s1[TBL_SLOT_W-1:0];
      rx_payload_s2 <= rx_b0_data_s1[TBL_SLOT_W+:PAYLOAD_W];
      rx_b1_data_s2 <= rx_in_data_s0;
    end
  end

  // Decode slot 0
  wire [2:0] rx_type = rx_slot0_s2[TBL_S0_TYPE_LSB+:TBL_S0_TYPE_W];
  wire rx_linkup = rx_slot0_s2[TBL_S0_LINKUP];
  wire rx_init_ack = rx_slot0_s2[TBL_S0_INIT_ACK];
  wire rx_nak = rx_slot0_s2[TBL_S0_NAK];
  wire [TBL_SEQ_W-1:0] rx_seq = rx_slot0_s2[TBL_S0_SEQ_LSB+:TBL_SEQ_W];
  wire [TBL_SEQ_W-1:0] rx_ack = rx_slot0_s2[TBL_S0_ACK_LSB+:TBL_SEQ_W];
  wire [TBL_CU_W-1:0] rx_cu0 = rx_slot0_s2[TBL_S0_CU0_LSB+:TBL_CU_W];
  wire [TBL_CU_W-1:0] rx_cu1 = rx_slot0_s2[TBL_S0_CU1_LSB+:TBL_CU_W];
  wire [TBL_S0_KIND_W-1:0] rx_kinds = rx_slot0_s2[TBL_S0_KIND_LSB+:TBL_S0_KIND_W];

  wire rx_good = rx_flit_valid_s2 & rx_crc_ok_s2;
  wire rx_open = lc_rx_open & ~lc_flush;
  wire rx_is_data = (rx_type == TBL_FT_DATA);
  wire rx_is_credit = (rx_type == TBL_FT_CREDIT);
  wire rx_has_ack = rx_is_data | rx_is_credit | (rx_type == TBL_FT_IDLE);
  wire rx_is_sync = (rx_type == TBL_FT_SYNC);
  wire rx_is_init = (rx_type == TBL_FT_INIT);

  // Classify the sequence number against the expected one
  reg [TBL_SEQ_W-1:0] rx_expected_q;
  reg rx_nak_sent_q;
  reg rx_nak_pending_q;

  wire [TBL_SEQ_W-1:0] rx_seq_diff = rx_seq - rx_expected_q;
  wire rx_seq_dup = rx_seq_diff[TBL_SEQ_W-1];
  wire rx_seq_next = (rx_seq_diff == {TBL_SEQ_W{1'b0}});
  wire rx_data_open = rx_good & rx_open & rx_is_data;
  wire rx_accept = rx_data_open & rx_seq_next;
  wire rx_gap = rx_data_open & ~rx_seq_next & ~rx_seq_dup;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_expected_q <= {TBL_SEQ_W{1'b0}};
      rx_nak_sent_q <= 1'b0;
      rx_nak_pending_q <= 1'b0;
    end else if (lc_flush) begin
      rx_expected_q <= {TBL_SEQ_W{1'b0}};
      rx_nak_sent_q <= 1'b0;
      rx_nak_pending_q <= 1'b0;
    end else begin
      if (rx_accept) begin
        rx_expected_q <= rx_expected_q + 1'b1;
        rx_nak_sent_q <= 1'b0;
      end else if (rx_gap && !rx_nak_sent_q) begin
        rx_nak_sent_q <= 1'b1;
      end

      if (rx_gap && !rx_nak_sent_q) rx_nak_pending_q <= 1'b1;
      else if (cm_nak_sent) rx_nak_pending_q <= 1'b0;
    end
  end

  // Merge slot 0 credit fields and the credit flit payload into dense lanes
  reg [TBL_NUM_POOL_CNT-1:0] rx_cu_mask;
  reg [TBL_NUM_POOL_CNT*TBL_DELTA_W-1:0] rx_cu_cnt;
  reg [TBL_DELTA_W-1:0] rx_lane_delta;
  integer lane;

  wire [3:0] rx_cu0_index = {rx_cu0[TBL_CU_VC_LSB+:TBL_VC_W], rx_cu0[TBL_CU_POOL]};
  wire [3:0] rx_cu1_index = {rx_cu1[TBL_CU_VC_LSB+:TBL_VC_W], rx_cu1[TBL_CU_POOL]};

  always @* begin
    for (lane = 0; lane < TBL_NUM_POOL_CNT; lane = lane + 1) begin
      rx_lane_delta = rx_is_credit ? rx_payload_s2[TBL_DELTA_W*lane+:TBL_DELTA_W] :
          {TBL_DELTA_W{1'b0}};
      if (rx_lane_delta != {TBL_DELTA_W{1'b0}}) begin
        rx_cu_mask[lane] = 1'b1;
        rx_cu_cnt[TBL_DELTA_W*lane+:TBL_DELTA_W] = rx_lane_delta;
      end else if (rx_cu0[TBL_CU_VALID] && (rx_cu0_index == lane[3:0])) begin
        rx_cu_mask[lane] = 1'b1;
        rx_cu_cnt[TBL_DELTA_W*lane+:TBL_DELTA_W] = rx_cu0[TBL_CU_CNT_LSB+:TBL_DELTA_W];
      end else if (rx_cu1[TBL_CU_VALID] && (rx_cu1_index == lane[3:0])) begin
        rx_cu_mask[lane] = 1'b1;
        rx_cu_cnt[TBL_DELTA_W*lane+:TBL_DELTA_W] = rx_cu1[TBL_CU_CNT_LSB+:TBL_DELTA_W];
      end else begin
        rx_cu_mask[lane] = 1'b0;
        rx_cu_cnt[TBL_DELTA_W*lane+:TBL_DELTA_W] = {TBL_DELTA_W{1'b0}};
      end
    end
  end

  // Unpack the 13-bit counts from their 16-bit lanes
  reg [TBL_NUM_POOL_CNT*TBL_CNT_W-1:0] rx_sync_cnt;
  reg [TBL_NUM_VC*TBL_CNT_W-1:0] rx_init_res;

  always @* begin
    for (lane = 0; lane < TBL_NUM_POOL_CNT; lane = lane + 1) begin
      rx_sync_cnt[TBL_CNT_W*lane+:TBL_CNT_W] = rx_payload_s2[TBL_LANE_W*lane+:TBL_CNT_W];
    end
    for (lane = 0; lane < TBL_NUM_VC; lane = lane + 1) begin
      rx_init_res[TBL_CNT_W*lane+:TBL_CNT_W] = rx_payload_s2[TBL_LANE_W*lane+:TBL_CNT_W];
    end
  end

  // Register the results
  reg rx_good_s3;
  reg [2:0] rx_type_s3;
  reg rx_linkup_s3;
  reg rx_init_ack_s3;
  reg rx_ack_valid_s3;
  reg [TBL_SEQ_W-1:0] rx_ack_s3;
  reg rx_nak_s3;
  reg rx_cu_valid_s3;
  reg [TBL_NUM_POOL_CNT-1:0] rx_cu_mask_s3;
  reg [TBL_NUM_POOL_CNT*TBL_DELTA_W-1:0] rx_cu_cnt_s3;
  reg rx_sync_valid_s3;
  reg [TBL_NUM_POOL_CNT*TBL_CNT_W-1:0] rx_sync_cnt_s3;
  reg rx_init_valid_s3;
  reg [TBL_NUM_VC*TBL_CNT_W-1:0] rx_init_res_s3;
  reg [TBL_CNT_W-1:0] rx_init_shared_s3;
  reg rx_ru_valid_s3;
  reg rx_ru_beat_s3;
  reg [TBL_BEAT_W-1:0] rx_ru_data_s3;
  reg [TBL_S0_KIND_W-1:0] rx_ru_kinds_s3;
  reg rx_ev_crc_s3;
  reg rx_ev_seq_s3;

  wire rx_ack_open = rx_good & rx_open & rx_has_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_good_s3 <= 1'b0;
      rx_ack_valid_s3 <= 1'b0;
      rx_cu_valid_s3 <= 1'b0;
      rx_sync_valid_s3 <= 1'b0;
      rx_init_valid_s3 <= 1'b0;
      rx_ru_valid_s3 <= 1'b0;
      rx_ru_beat_s3 <= 1'b0;
      rx_ev_crc_s3 <= 1'b0;
      rx_ev_seq_s3 <= 1'b0;
    end else begin
      rx_good_s3 <= rx_good;
      rx_ack_valid_s3 <= rx_ack_open;
      rx_cu_valid_s3 <= rx_ack_open;
      rx_sync_valid_s3 <= rx_good & rx_open & rx_is_sync;
      rx_init_valid_s3 <= rx_good & rx_is_init;
      rx_ev_crc_s3 <= rx_flit_valid_s2 & ~rx_crc_ok_s2;
      rx_ev_seq_s3 <= rx_gap;

      // Send beat 1 right after beat 0 unless the link flushes in between
      if (rx_accept) begin
        rx_ru_valid_s3 <= 1'b1;
        rx_ru_beat_s3  <= 1'b0;
      end else if (rx_ru_valid_s3 && !rx_ru_beat_s3 && !lc_flush) begin
        rx_ru_valid_s3 <= 1'b1;
        rx_ru_beat_s3  <= 1'b1;
      end else begin
        rx_ru_valid_s3 <= 1'b0;
        rx_ru_beat_s3  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rx_good) begin
      rx_type_s3 <= rx_type;
      rx_linkup_s3 <= rx_linkup;
      rx_init_ack_s3 <= rx_init_ack;
      rx_ack_s3 <= rx_ack;
      rx_nak_s3 <= rx_nak;
      rx_cu_mask_s3 <= rx_cu_mask;
      rx_cu_cnt_s3 <= rx_cu_cnt;
      rx_sync_cnt_s3 <= rx_sync_cnt;
      rx_init_res_s3 <= rx_init_res;
      rx_init_shared_s3 <= rx_payload_s2[TBL_SLOT_W+:TBL_CNT_W];
    end

    if (rx_accept) begin
      rx_ru_data_s3  <= rx_b0_data_s1;
      rx_ru_kinds_s3 <= rx_kinds;
    end else if (rx_ru_valid_s3 && !rx_ru_beat_s3) begin
      rx_ru_data_s3 <= rx_b1_data_s2;
    end
  end

  assign rx_flit_good = rx_good_s3;
  assign rx_flit_type = rx_type_s3;
  assign rx_flit_linkup = rx_linkup_s3;
  assign rx_flit_init_ack = rx_init_ack_s3;
  // Hold back results of the old session in the flush cycle
  assign pr_ack_valid = rx_ack_valid_s3 & ~lc_flush;
  assign pr_ack_seq = rx_ack_s3;
  assign pr_nak = rx_nak_s3;
  assign rc_valid = rx_cu_valid_s3 & ~lc_flush;
  assign rc_mask = rx_cu_mask_s3;
  assign rc_cnt = rx_cu_cnt_s3;
  assign rc_sync_valid = rx_sync_valid_s3 & ~lc_flush;
  assign rc_sync_cnt = rx_sync_cnt_s3;
  assign rc_init_valid = rx_init_valid_s3 & ~lc_flush;
  assign rc_init_res = rx_init_res_s3;
  assign rc_init_shared = rx_init_shared_s3;
  assign ru_valid = rx_ru_valid_s3 & ~lc_flush;
  assign ru_beat = rx_ru_beat_s3;
  assign ru_data = rx_ru_data_s3;
  assign ru_kinds = rx_ru_kinds_s3;
  assign rx_ack_seq = rx_expected_q;
  assign rx_nak_pending = rx_nak_pending_q;
  assign ev_crc = rx_ev_crc_s3;
  assign ev_seq = rx_ev_seq_s3;

endmodule
