// Credit loop proof harness

module tbl_credit_loop_fv #(
    parameter integer NUM_VC = 2,
    parameter integer CNT_W = 6,
    parameter integer DELTA_W = 4,
    parameter integer DEPTH = 2,
    parameter integer RES_SLOTS = 24,
    parameter integer SHARED_SLOTS = 40
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_VC*CNT_W-1:0] init_res,
    input wire [CNT_W-1:0] init_shared,
    input wire [1:0] debit_valid,
    input wire [5:0] debit_vc,
    input wire [1:0] debit_pool,
    input wire [9:0] debit_cnt,
    input wire arrive_valid,
    input wire [3:0] arrive_count,
    input wire [2:0] arrive_vc,
    input wire arrive_pool,
    input wire [1:0] free_valid,
    input wire [5:0] free_vc,
    input wire [1:0] free_pool,
    input wire [9:0] free_cnt,
    input wire [7:0] cfg_credit_thresh,
    input wire [7:0] cfg_credit_timer,
    input wire [15:0] cfg_sync_interval,
    input wire draw_valid,
    input wire [2:0] draw_type,
    input wire chan_pop,
    input wire chan_keep
);

  localparam integer NIDX = 2 * NUM_VC;
  localparam integer CW = CNT_W;
  localparam integer DW = DELTA_W;
  localparam integer VW = (NUM_VC > 1) ? $clog2(NUM_VC) : 1;
  localparam integer IW = VW + 1;
  localparam integer WW = CW + 6;
  localparam integer CHAN_W = $clog2(DEPTH + 1);
  localparam integer OUT_W = (CW < 8) ? CW : 8;

  integer i;
  integer e;
  integer k;

  // Deliver the slots of one (VC, pool) pair in the first slots of a beat
  wire [7:0] arrive_slot = 8'hff >> (4'd8 - arrive_count);

  // Hold reset for the first cycle only
  reg start_q = 1'b1;
  always @(posedge clk) start_q <= 1'b0;

  always @(*) assume (rst_n == !start_q);

  // Send the init flit once, right after reset, within the receiver's pools
  reg up_q;
  reg [CW-1:0] res_size_q[0:NUM_VC-1];
  reg [CW-1:0] sh_size_q;
  wire init_valid = rst_n && !up_q;

  always @(*) begin
    for (i = 0; i < NUM_VC; i = i + 1) assume (init_res[CW*i+:CW] <= RES_SLOTS);
    assume (init_shared <= SHARED_SLOTS);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else if (init_valid) begin
      up_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (init_valid) begin
      for (i = 0; i < NUM_VC; i = i + 1) res_size_q[i] <= init_res[CW*i+:CW];
      sh_size_q <= init_shared;
    end
  end

  // Sender, receiver and the receiver's pool accounting under proof
  wire rc_valid;
  wire [NIDX-1:0] rc_mask;
  wire [NIDX*DW-1:0] rc_cnt;
  wire rc_sync_valid;
  wire [NIDX*CW-1:0] rc_sync_cnt;
  wire [NUM_VC*CW-1:0] trk_res_avail;
  wire [NUM_VC*CW-1:0] trk_sh_used;
  wire [CW-1:0] trk_sh_avail;
  wire ev_sync;
  wire [25:0] cr_slot0_cu;
  wire cr_credit_due;
  wire [NIDX*DW-1:0] cr_credit_payload;
  wire cr_sync_due;
  wire [NIDX*CW-1:0] cr_sync_cnt;
  wire [NIDX*CW-1:0] oc_occ;
  wire [CW:0] oc_shared;
  wire ev_overflow;

  tbl_credit_trk #(
      .NUM_VC (NUM_VC),
      .CNT_W  (CNT_W),
      .DELTA_W(DELTA_W)
  ) u_trk (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (1'b0),
      .rc_valid      (rc_valid),
      .rc_mask       (rc_mask),
      .rc_cnt        (rc_cnt),
      .rc_sync_valid (rc_sync_valid),
      .rc_sync_cnt   (rc_sync_cnt),
      .rc_init_valid (init_valid),
      .rc_init_res   (init_res),
      .rc_init_shared(init_shared),
      .pk_debit_valid(debit_valid),
      .pk_debit_vc   (debit_vc),
      .pk_debit_pool (debit_pool),
      .pk_debit_cnt  (debit_cnt),
      .trk_res_avail (trk_res_avail),
      .trk_sh_used   (trk_sh_used),
      .trk_sh_avail  (trk_sh_avail),
      .ev_sync       (ev_sync)
  );

  tbl_credit_ret #(
      .NCONS  (2),
      .NUM_VC (NUM_VC),
      .CNT_W  (CNT_W),
      .DELTA_W(DELTA_W)
  ) u_ret (
      .clk              (clk),
      .rst_n            (rst_n),
      .lc_flush         (1'b0),
      .cn_free_valid    (free_valid),
      .cn_free_vc       (free_vc),
      .cn_free_pool     (free_pool),
      .cn_free_cnt      (free_cnt),
      .cfg_credit_thresh(cfg_credit_thresh),
      .cfg_credit_timer (cfg_credit_timer),
      .cfg_sync_interval(cfg_sync_interval),
      .cm_draw_valid    (draw_valid),
      .cm_draw_type     (draw_type),
      .cr_slot0_cu      (cr_slot0_cu),
      .cr_credit_due    (cr_credit_due),
      .cr_credit_payload(cr_credit_payload),
      .cr_sync_due      (cr_sync_due),
      .cr_sync_cnt      (cr_sync_cnt)
  );

  tbl_rxbuf_occ #(
      .NCONS       (2),
      .NUM_VC      (NUM_VC),
      .CNT_W       (CNT_W),
      .RES_SLOTS   (RES_SLOTS),
      .SHARED_SLOTS(SHARED_SLOTS)
  ) u_occ (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (1'b0),
      .up_valid     (arrive_valid),
      .up_slot_valid(arrive_slot),
      .up_slot_vc   ({8{arrive_vc}}),
      .up_slot_pool ({8{arrive_pool}}),
      .cn_free_valid(free_valid),
      .cn_free_vc   (free_vc),
      .cn_free_pool (free_pool),
      .cn_free_cnt  (free_cnt),
      .oc_occ       (oc_occ),
      .oc_shared    (oc_shared),
      .ev_overflow  (ev_overflow)
  );

  // Split debits, arrivals and frees per (VC, pool) pair
  reg [WW-1:0] debit_sum[0:NIDX-1];
  reg [WW-1:0] arrive_sum[0:NIDX-1];
  reg [WW-1:0] free_sum[0:NIDX-1];
  reg [WW-1:0] sh_debit_sum;
  always @(*) begin
    sh_debit_sum = 0;
    for (i = 0; i < NIDX; i = i + 1) begin
      debit_sum[i]  = 0;
      arrive_sum[i] = 0;
      free_sum[i]   = 0;
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (debit_valid[k]) begin
        debit_sum[{
          debit_vc[3*k+:VW], debit_pool[k]
        }] = debit_sum[{debit_vc[3*k+:VW], debit_pool[k]}] + debit_cnt[5*k+:5];
        if (debit_pool[k]) sh_debit_sum = sh_debit_sum + debit_cnt[5*k+:5];
      end
      if (free_valid[k]) begin
        free_sum[{
          free_vc[3*k+:VW], free_pool[k]
        }] = free_sum[{free_vc[3*k+:VW], free_pool[k]}] + free_cnt[5*k+:5];
      end
    end
    if (arrive_valid) arrive_sum[{arrive_vc[VW-1:0], arrive_pool}] = arrive_count;
  end

  // Count slots sent, in flight and held, and slots freed
  reg [CW-1:0] sent_q[0:NIDX-1];
  reg [CW-1:0] freed_q[0:NIDX-1];
  reg [CW:0] in_flight_q[0:NIDX-1];
  reg [CW:0] held_q[0:NIDX-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NIDX; i = i + 1) begin
        sent_q[i] <= 0;
        freed_q[i] <= 0;
        in_flight_q[i] <= 0;
        held_q[i] <= 0;
      end
    end else begin
      for (i = 0; i < NIDX; i = i + 1) begin
        sent_q[i] <= sent_q[i] + debit_sum[i][CW-1:0];
        freed_q[i] <= freed_q[i] + free_sum[i][CW-1:0];
        in_flight_q[i] <= in_flight_q[i] + debit_sum[i][CW:0] - arrive_sum[i][CW:0];
        held_q[i] <= held_q[i] + arrive_sum[i][CW:0] - free_sum[i][CW:0];
      end
    end
  end

  // Send only on the sender's credits, deliver and free only what exists
  always @(*) begin
    for (k = 0; k < 2; k = k + 1) begin
      if (debit_valid[k]) assume (debit_cnt[5*k+:5] != 0 && debit_cnt[5*k+:5] <= 19);
      if (free_valid[k]) assume (free_cnt[5*k+:5] != 0);
      if (debit_valid[k]) assume (debit_vc[3*k+:3] < NUM_VC);
      if (free_valid[k]) assume (free_vc[3*k+:3] < NUM_VC);
    end
    if (arrive_valid) assume (arrive_vc < NUM_VC && arrive_count != 0 && arrive_count <= 8);
    for (i = 0; i < NIDX; i = i + 1) begin
      if (i % 2 == 0) assume (debit_sum[i] <= trk_res_avail[CW*(i/2)+:CW]);
      assume (arrive_sum[i] <= in_flight_q[i]);
      assume (free_sum[i] <= held_q[i]);
    end
    assume (sh_debit_sum <= trk_sh_avail);
    if (!up_q) assume (debit_valid == 2'b00);
  end

  // Draw one flit type at a time, at most every other cycle
  reg draw_last_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) draw_last_q <= 1'b0;
    else draw_last_q <= draw_valid;
  end

  always @(*) begin
    if (draw_valid) assume (!draw_last_q && draw_type <= 3'd3);
  end

  // Channel: an in-order queue of credit information that may lose any entry
  reg chan_sync_q[0:DEPTH-1];
  reg [NIDX-1:0] chan_mask_q[0:DEPTH-1];
  reg [NIDX*CW-1:0] chan_value_q[0:DEPTH-1];
  reg [CHAN_W-1:0] chan_count_q;

  reg draw_sync;
  reg [NIDX-1:0] draw_mask;
  reg [NIDX*CW-1:0] draw_value;
  always @(*) begin
    draw_sync  = draw_type == 3'd3;
    draw_mask  = 0;
    draw_value = 0;
    if (draw_type == 3'd3) begin
      draw_mask  = {NIDX{1'b1}};
      draw_value = cr_sync_cnt;
    end else if (draw_type == 3'd2) begin
      for (i = 0; i < NIDX; i = i + 1) begin
        draw_mask[i] = cr_credit_payload[DW*i+:DW] != 0;
        draw_value[CW*i+:CW] = {{(CW - DW) {1'b0}}, cr_credit_payload[DW*i+:DW]};
      end
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        if (cr_slot0_cu[13*k]) begin
          draw_mask[{cr_slot0_cu[13*k+1+:VW], cr_slot0_cu[13*k+4]}] = 1'b1;
          draw_value[CW*{cr_slot0_cu[13*k+1+:VW], cr_slot0_cu[13*k+4]}+:CW] = {
            {(CW - DW) {1'b0}}, cr_slot0_cu[13*k+5+:DW]
          };
        end
      end
    end
  end

  always @(*) begin
    if (chan_pop) assume (chan_count_q != 0);
    if (draw_valid && !chan_pop) assume (chan_count_q < DEPTH);
  end

  wire [CHAN_W-1:0] chan_after_pop = chan_count_q - chan_pop;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_count_q <= 0;
    end else begin
      chan_count_q <= chan_after_pop + draw_valid;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (chan_pop && e + 1 < DEPTH) begin
        chan_sync_q[e]  <= chan_sync_q[e+1];
        chan_mask_q[e]  <= chan_mask_q[e+1];
        chan_value_q[e] <= chan_value_q[e+1];
      end
      if (draw_valid && e == chan_after_pop) begin
        chan_sync_q[e]  <= draw_sync;
        chan_mask_q[e]  <= draw_mask;
        chan_value_q[e] <= draw_value;
      end
    end
  end

  // Deliver the head entry unless it is lost
  wire deliver = chan_pop && chan_keep;
  assign rc_valid = deliver && !chan_sync_q[0];
  assign rc_sync_valid = deliver && chan_sync_q[0];
  assign rc_sync_cnt = chan_value_q[0];
  assign rc_mask = chan_mask_q[0];
  genvar gv;
  generate
    for (gv = 0; gv < NIDX; gv = gv + 1) begin : g_cnt
      assign rc_cnt[DW*gv+:DW] = chan_value_q[0][CW*gv+:DW];
    end
  endgenerate

  // Size of each pair
  function automatic [CW-1:0] pair_size(input integer index);
    pair_size = (index % 2) ? sh_size_q : res_size_q[index/2];
  endfunction

  // Walk the credit information in flight from the oldest, per pair. Each
  // base (the sender's returned count, then every sync value, then the
  // receiver's reported count) is given as its distance below the freed
  // count. Bases must not move backwards, and the deltas between two bases
  // must fit between them.
  reg [NIDX-1:0] chain_ok;
  reg [  CW-1:0] base_dist;
  reg [  CW-1:0] next_dist;
  reg [  WW-1:0] delta_acc;
  reg [  WW-1:0] report_dist;
  reg [  CW-1:0] entry_value;
  always @(*) begin
    for (i = 0; i < NIDX; i = i + 1) begin
      chain_ok[i] = 1'b1;
      base_dist   = freed_q[i] - u_trk.tk_returned_q[i];
      delta_acc   = 0;

      // Stage in the sender
      if (u_trk.tk_sync_valid_s1) begin
        next_dist = freed_q[i] - u_trk.tk_sync_s1[CW*i+:CW];
        if (next_dist > base_dist || base_dist - next_dist < delta_acc) chain_ok[i] = 1'b0;
        base_dist = next_dist;
        delta_acc = 0;
      end else if (u_trk.tk_delta_valid_s1 && u_trk.tk_mask_s1[i]) begin
        delta_acc = delta_acc + u_trk.tk_cnt_s1[DW*i+:DW];
      end

      // Entries in the channel
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (e < chan_count_q) begin
          entry_value = chan_value_q[e][CW*i+:CW];
          if (chan_sync_q[e]) begin
            next_dist = freed_q[i] - entry_value;
            if (next_dist > base_dist || base_dist - next_dist < delta_acc) chain_ok[i] = 1'b0;
            base_dist = next_dist;
            delta_acc = 0;
          end else if (chan_mask_q[e][i]) begin
            delta_acc = delta_acc + entry_value[DW-1:0];
          end
        end
      end

      // Receiver's reported count
      report_dist = u_ret.cr_pending_q[i] + u_ret.cr_free_s1[i];
      if (report_dist > base_dist || base_dist - report_dist < delta_acc) chain_ok[i] = 1'b0;
    end
  end

  // Occupancy of the shared pool
  reg [WW-1:0] sh_occupancy;
  reg [WW-1:0] sh_outstanding;
  reg [WW-1:0] sh_returning;
  always @(*) begin
    sh_occupancy   = 0;
    sh_outstanding = 0;
    sh_returning   = u_trk.tk_sh_ret_sum_s3;
    for (i = 0; i < NUM_VC; i = i + 1) begin
      sh_occupancy   = sh_occupancy + in_flight_q[2*i+1] + held_q[2*i+1];
      sh_outstanding = sh_outstanding + u_trk.tk_outstanding_q[2*i+1];
      sh_returning   = sh_returning + u_trk.tk_sh_ret_s2[i];
    end
  end

  // Slots held as the receiver's accounting sees them one cycle back, and the
  // slot counts still in its input stages
  reg [WW-1:0] held_last[0:NIDX-1];
  reg [WW-1:0] sh_held_last;
  reg [WW-1:0] sh_staged;
  always @(*) begin
    sh_held_last = 0;
    for (i = 0; i < NIDX; i = i + 1) begin
      held_last[i] = held_q[i] + u_occ.oc_out[i] - u_occ.oc_in[i];
      if (i % 2 == 1) sh_held_last = sh_held_last + held_last[i];
    end
    sh_staged = u_occ.oc_in_sh_q + u_occ.oc_in_sh;
  end

  // Credit safety: the sender's credits plus the slots in flight and held
  // never exceed the pools it was given, and the receiver never overflows
  always @(*) begin
    if (rst_n && up_q) begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        assert (WW'(trk_res_avail[CW*i+:CW]) + in_flight_q[2*i] + held_q[2*i] <= res_size_q[i]);
      end
      assert (trk_sh_avail + sh_occupancy <= sh_size_q);
    end
    if (rst_n) assert (!ev_overflow);
  end

  function automatic [OUT_W-1:0] staged_shared(input freeing);
    integer v;
    staged_shared = 0;
    for (v = 0; v < NUM_VC; v = v + 1)
    staged_shared = staged_shared + (freeing ? u_occ.oc_out_q[2*v+1] : u_occ.oc_in_q[2*v+1]);
  endfunction

  function automatic [WW-1:0] held_shared_sum();
    integer v;
    held_shared_sum = 0;
    for (v = 0; v < NUM_VC; v = v + 1) held_shared_sum = held_shared_sum + held_q[2*v+1];
  endfunction

  // Links between the units and the harness counts, kept for k-induction
  always @(*) begin
    if (rst_n && up_q) begin
      for (i = 0; i < NUM_VC; i = i + 1) begin
        assert (u_trk.tk_res_size_q[i] == res_size_q[i]);
        assert (res_size_q[i] <= RES_SLOTS);
        assert (WW'(trk_res_avail[CW*i+:CW]) + u_trk.tk_outstanding_q[2*i] <= res_size_q[i]);
      end
      assert (u_trk.tk_sh_size_q == sh_size_q);
      assert (sh_size_q <= SHARED_SLOTS);
      assert (u_trk.tk_sh_total_q == sh_outstanding + sh_returning);
      assert (WW'(trk_sh_avail) + u_trk.tk_sh_total_q <= sh_size_q);
      for (i = 0; i < NIDX; i = i + 1) begin
        assert (u_trk.tk_outstanding_q[i] <= pair_size(i));
        assert (WW'(in_flight_q[i]) + held_q[i] <= u_trk.tk_outstanding_q[i]);
        assert (held_last[i] <= pair_size(i));
      end
      assert (sh_held_last <= sh_size_q);
    end
    if (rst_n) begin
      assert (!(u_trk.tk_sync_valid_s1 && u_trk.tk_delta_valid_s1));
      assert (chan_count_q <= DEPTH);
      for (i = 0; i < NIDX; i = i + 1) begin
        assert (u_trk.tk_returned_q[i] + u_trk.tk_outstanding_q[i] == sent_q[i]);
        assert (WW'(CW'(sent_q[i] - freed_q[i])) == WW'(in_flight_q[i]) + held_q[i]);
        assert (u_ret.cr_freed_q[i] + u_ret.cr_free_s1[i] == freed_q[i]);
        assert (WW'(in_flight_q[i]) + held_q[i] < (1 << CW));
        assert (chain_ok[i]);
        if (!draw_last_q) assert (u_ret.cr_payload_q[i] <= u_ret.cr_pending_q[i]);

        // Receiver's accounting against the slots held
        assert (u_occ.oc_occ_q[i] + u_occ.oc_in_q[i] + u_occ.oc_in[i] ==
              CW'(held_q[i] + u_occ.oc_out_q[i] + u_occ.oc_out[i]));
      end
      assert ((CW + 1)'(u_occ.oc_sh_q + sh_staged) ==
            (CW + 1)'(held_shared_sum() + u_occ.oc_out_sh_q + u_occ.oc_out_sh));
      assert (u_occ.oc_in_sh_q == staged_shared(1'b0));
      assert (u_occ.oc_out_sh_q == staged_shared(1'b1));
      assert (!u_occ.oc_over_q);
      for (k = 0; k < 8; k = k + 1) begin
        if (u_occ.oc_up_valid_q && u_occ.oc_slot_valid_q[k])
          assert (u_occ.oc_slot_vc_q[3*k+:3] < NUM_VC);
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (u_occ.oc_free_valid_q[k]) assert (u_occ.oc_free_vc_q[3*k+:3] < NUM_VC);
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (u_ret.cr_cu_q[k][0]) begin
          assert (u_ret.cr_cu_q[k][5+:DW] != 0);
          assert (u_ret.cr_cu_q[k][5+:DW] <= u_ret.cr_pending_q[{
          u_ret.cr_cu_q[k][1+:VW], u_ret.cr_cu_q[k][4]
        }]);
          assert (u_ret.cr_cu_q[k][3:1] < NUM_VC);
        end
      end
      if (u_ret.cr_cu_q[0][0] && u_ret.cr_cu_q[1][0])
        assert (u_ret.cr_cu_q[0][4:1] != u_ret.cr_cu_q[1][4:1]);
      assert ((u_ret.cr_first_q & (u_ret.cr_first_q - 1'b1)) == 0);
      assert ((u_ret.cr_second_q & (u_ret.cr_second_q - 1'b1)) == 0);
      assert ((u_ret.cr_first_q & u_ret.cr_second_q) == 0);
    end
  end

  // Everything starts empty after reset
  always @(*) begin
    if (rst_n && !up_q) begin
      assert (chan_count_q == 0 && !draw_last_q);
      assert (!u_trk.tk_sync_valid_s1 && !u_trk.tk_delta_valid_s1);
      assert (u_trk.tk_sh_total_q == 0 && u_trk.tk_sh_ret_sum_s3 == 0 && trk_sh_avail == 0);
      assert (trk_res_avail == 0 && cr_slot0_cu == 0);
      assert (u_trk.tk_sh_size_q == 0);
      for (i = 0; i < NUM_VC; i = i + 1)
      assert (u_trk.tk_sh_ret_s2[i] == 0 && u_trk.tk_res_size_q[i] == 0);
      for (i = 0; i < NIDX; i = i + 1) begin
        assert (u_trk.tk_outstanding_q[i] == 0 && u_trk.tk_returned_q[i] == 0);
        assert (sent_q[i] == 0 && freed_q[i] == 0 && in_flight_q[i] == 0 && held_q[i] == 0);
        assert (u_ret.cr_freed_q[i] == 0 && u_ret.cr_pending_q[i] == 0);
        assert (u_ret.cr_free_s1[i] == 0 && u_ret.cr_payload_q[i] == 0);
        assert (u_occ.oc_occ_q[i] == 0 && u_occ.oc_in_q[i] == 0 && u_occ.oc_out_q[i] == 0);
      end
    end
  end

  // Mark pairs whose delta was lost since the sender last took a sync
  reg [NIDX-1:0] lost_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 0;
    end else begin
      for (int j = 0; j < NIDX; j++) begin
        if (u_trk.tk_sync_valid_s1) lost_q[j] <= 1'b0;
        else if (chan_pop && !chan_keep && !chan_sync_q[0] && chan_mask_q[0][j]) lost_q[j] <= 1'b1;
      end
    end
  end

  reg applied_sync_q;
  always @(posedge clk) applied_sync_q <= u_trk.tk_sync_valid_s1;

  // Reach a sync that restores a lost delta, and the sender's view equal to the free space
  always @(*) begin
    if (rst_n && up_q) begin
      cover (u_trk.tk_sync_valid_s1 && lost_q[0] && !u_trk.tk_reject[0] && u_trk.tk_return[0] != 0);
      cover (lost_q[1] == 1'b0 && u_trk.tk_returned_q[1] == freed_q[1] && freed_q[1] != 0 &&
             u_trk.tk_outstanding_q[1] == in_flight_q[1] + held_q[1] && applied_sync_q);
    end
  end

endmodule
