// Receive path unit test

module tb_rx;

  localparam int CYCLE_LIMIT = 300000;
  localparam int MAX_PRINT = 30;

  localparam logic [2:0] FT_IDLE = 3'd0;
  localparam logic [2:0] FT_DATA = 3'd1;
  localparam logic [2:0] FT_CREDIT = 3'd2;
  localparam logic [2:0] FT_SYNC = 3'd3;
  localparam logic [2:0] FT_INIT = 3'd4;

  localparam logic [1:0] SK_EMPTY = 2'd0;
  localparam logic [1:0] SK_HDR = 2'd1;
  localparam logic [1:0] SK_DATA = 2'd2;
  localparam logic [1:0] SK_STRB = 2'd3;

  // Link control states of the model
  localparam int LS_FLUSH = 0;
  localparam int LS_QUIET = 1;
  localparam int LS_WAIT = 2;
  localparam int LS_ACKED = 3;
  localparam int LS_UP = 4;

  // Design under test

  logic clk;
  logic rst_n;
  logic pcs_rx_valid;
  logic pcs_rx_sof;
  logic [1023:0] pcs_rx_data;
  logic cm_nak_sent;
  logic rp_link_fail;
  logic cfg_restart;
  logic [15:0] cfg_init_quiet;

  logic lc_up;
  logic lc_initializing;
  logic lc_failed;
  logic lc_send_init;
  logic lc_init_ack;
  logic lc_rx_open;
  logic lc_flush;
  logic ev_peer_reset;
  logic rx_flit_good;
  logic [2:0] rx_flit_type;
  logic rx_flit_linkup;
  logic rx_flit_init_ack;
  logic pr_ack_valid;
  logic [9:0] pr_ack_seq;
  logic pr_nak;
  logic rc_valid;
  logic [15:0] rc_mask;
  logic [127:0] rc_cnt;
  logic rc_sync_valid;
  logic [207:0] rc_sync_cnt;
  logic rc_init_valid;
  logic [103:0] rc_init_res;
  logic [12:0] rc_init_shared;
  logic ru_valid;
  logic ru_beat;
  logic [1023:0] ru_data;
  logic [29:0] ru_kinds;
  logic [9:0] rx_ack_seq;
  logic rx_nak_pending;
  logic ev_crc;
  logic ev_seq;
  logic up_valid;
  logic [7:0] up_slot_valid;
  logic [23:0] up_slot_vc;
  logic [7:0] up_slot_pool;
  logic [7:0] up_slot_som;
  logic [7:0] up_slot_eom;
  logic [1023:0] up_slots;
  logic ev_malformed;
  logic ev_nofit;
  logic up_abort;
  logic [15:0] up_drop_mask;
  logic [63:0] up_drop_cnt;

  tbl_link_ctrl u_link_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_flit_good    (rx_flit_good),
      .rx_flit_type    (rx_flit_type),
      .rx_flit_linkup  (rx_flit_linkup),
      .rx_flit_init_ack(rx_flit_init_ack),
      .rp_link_fail    (rp_link_fail),
      .cfg_restart     (cfg_restart),
      .cfg_init_quiet  (cfg_init_quiet),
      .lc_up           (lc_up),
      .lc_initializing (lc_initializing),
      .lc_failed       (lc_failed),
      .lc_send_init    (lc_send_init),
      .lc_init_ack     (lc_init_ack),
      .lc_rx_open      (lc_rx_open),
      .lc_flush        (lc_flush),
      .ev_peer_reset   (ev_peer_reset)
  );

  tbl_rx_check u_rx_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .pcs_rx_valid    (pcs_rx_valid),
      .pcs_rx_sof      (pcs_rx_sof),
      .pcs_rx_data     (pcs_rx_data),
      .lc_rx_open      (lc_rx_open),
      .lc_flush        (lc_flush),
      .rx_flit_good    (rx_flit_good),
      .rx_flit_type    (rx_flit_type),
      .rx_flit_linkup  (rx_flit_linkup),
      .rx_flit_init_ack(rx_flit_init_ack),
      .pr_ack_valid    (pr_ack_valid),
      .pr_ack_seq      (pr_ack_seq),
      .pr_nak          (pr_nak),
      .rc_valid        (rc_valid),
      .rc_mask         (rc_mask),
      .rc_cnt          (rc_cnt),
      .rc_sync_valid   (rc_sync_valid),
      .rc_sync_cnt     (rc_sync_cnt),
      .rc_init_valid   (rc_init_valid),
      .rc_init_res     (rc_init_res),
      .rc_init_shared  (rc_init_shared),
      .ru_valid        (ru_valid),
      .ru_beat         (ru_beat),
      .ru_data         (ru_data),
      .ru_kinds        (ru_kinds),
      .rx_ack_seq      (rx_ack_seq),
      .rx_nak_pending  (rx_nak_pending),
      .cm_nak_sent     (cm_nak_sent),
      .ev_crc          (ev_crc),
      .ev_seq          (ev_seq)
  );

  tbl_rx_unpack u_rx_unpack (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_flush     (lc_flush),
      .ru_valid     (ru_valid),
      .ru_beat      (ru_beat),
      .ru_data      (ru_data),
      .ru_kinds     (ru_kinds),
      .up_valid     (up_valid),
      .up_slot_valid(up_slot_valid),
      .up_slot_vc   (up_slot_vc),
      .up_slot_pool (up_slot_pool),
      .up_slot_som  (up_slot_som),
      .up_slot_eom  (up_slot_eom),
      .up_slots     (up_slots),
      .up_abort     (up_abort),
      .up_drop_mask (up_drop_mask),
      .up_drop_cnt  (up_drop_cnt),
      .rb_room_low  (1'b0),
      .ev_malformed (ev_malformed),
      .ev_nofit     (ev_nofit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Bookkeeping

  int cycle;
  int checks;
  int errors;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_PRINT) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Reference CRC-32, byte by byte, written apart from the design

  function automatic logic [31:0] crc_update(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] c;
    c = crc ^ {24'd0, data};
    for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : (c >> 1);
    return c;
  endfunction

  function automatic logic [31:0] flit_crc(input logic [2047:0] flit);
    /* verilator no_inline_task */
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 256; i++) c = crc_update(c, (i >= 12 && i < 16) ? 8'h00 : flit[8*i+:8]);
    return ~c;
  endfunction

  function automatic bit crc_self_test();
    logic [31:0] c;
    string text;
    text = "123456789";
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < text.len(); i++) c = crc_update(c, text[i]);
    return (~c == 32'hCBF4_3926);
  endfunction

  // Flit construction

  function automatic logic [2047:0] make_flit(
      input logic [2:0] ftype, input bit linkup, input bit init_ack, input bit nak,
      input logic [9:0] seq, input logic [9:0] ack, input logic [12:0] cu0, input logic [12:0] cu1,
      input logic [29:0] kinds, input logic [1919:0] payload);
    /* verilator no_inline_task */
    logic [2047:0] f;
    f = '0;
    f[2:0] = ftype;
    f[3] = linkup;
    f[4] = init_ack;
    f[5] = nak;
    f[17:8] = seq;
    f[27:18] = ack;
    f[44:32] = cu0;
    f[57:45] = cu1;
    f[93:64] = kinds;
    f[2047:128] = payload;
    f[127:96] = flit_crc(f);
    return f;
  endfunction

  function automatic logic [12:0] rand_cu(input int avoid);
    /* verilator no_inline_task */
    logic [12:0] cu;
    int idx;
    cu = '0;
    if ($urandom_range(1, 0) == 1) begin
      do idx = $urandom_range(15, 0); while (idx == avoid);
      cu[0] = 1'b1;
      cu[3:1] = idx[3:1];
      cu[4] = idx[0];
      cu[12:5] = 8'($urandom_range(255, 0));
    end
    return cu;
  endfunction

  function automatic int cu_index(input logic [12:0] cu);
    return cu[0] ? int'({cu[3:1], cu[4]}) : -1;
  endfunction

  function automatic logic [1919:0] rand_payload();
    /* verilator no_inline_task */
    logic [1919:0] p;
    for (int i = 0; i < 60; i++) p[32*i+:32] = $urandom();
    return p;
  endfunction

  // Control flit with random ack, NAK and credit fields where its type has them
  function automatic logic [2047:0] make_ctrl(input logic [2:0] ftype, input bit linkup,
                                              input bit init_ack);
    /* verilator no_inline_task */
    logic [12:0] cu0;
    logic [12:0] cu1;
    logic [1919:0] payload;
    logic [9:0] ack;
    bit nak;
    cu0 = '0;
    cu1 = '0;
    payload = '0;
    ack = '0;
    nak = 1'b0;
    if (ftype == FT_IDLE || ftype == FT_CREDIT) begin
      ack = 10'($urandom_range(1023, 0));
      nak = ($urandom_range(7, 0) == 0);
    end
    if (ftype == FT_IDLE) begin
      cu0 = rand_cu(-1);
      cu1 = rand_cu(cu_index(cu0));
    end
    if (ftype == FT_CREDIT) begin
      for (int i = 0; i < 16; i++) begin
        if ($urandom_range(1, 0) == 1) payload[8*i+:8] = 8'($urandom_range(255, 1));
      end
    end
    if (ftype == FT_SYNC || ftype == FT_INIT) begin
      for (int i = 0; i < 16; i++) payload[16*i+:16] = 16'($urandom());
    end
    return make_flit(ftype, linkup, init_ack, nak, 10'd0, ack, cu0, cu1, 30'd0, payload);
  endfunction

  // Beat driver with random gaps

  logic beat_sof_q[$];
  logic [1023:0] beat_data_q[$];
  int gap_pct;
  bit req_reset;
  bit req_fail;
  bit req_restart;
  int nak_delay;
  int nak_count;
  int rewind_seq;
  bit rewind_req;

  task automatic push_beat(input bit sof, input logic [1023:0] data);
    beat_sof_q.push_back(sof);
    beat_data_q.push_back(data);
  endtask

  task automatic push_flit(input logic [2047:0] f);
    push_beat(1'b1, f[1023:0]);
    push_beat(1'b0, f[2047:1024]);
  endtask

  task automatic drive_inputs();
    rst_n = !req_reset;
    rp_link_fail = req_fail;
    cfg_restart = req_restart;
    req_fail = 1'b0;
    req_restart = 1'b0;
    pcs_rx_valid = 1'b0;
    pcs_rx_sof = 1'b0;
    pcs_rx_data = {32{$urandom()}};
    if (!req_reset && beat_sof_q.size() > 0 && $urandom_range(99, 0) >= gap_pct) begin
      pcs_rx_valid = 1'b1;
      pcs_rx_sof   = beat_sof_q.pop_front();
      pcs_rx_data  = beat_data_q.pop_front();
    end

    // Answer a pending NAK after a random delay and rewind the sender
    cm_nak_sent = 1'b0;
    if (rst_n && rx_nak_pending) begin
      if (nak_delay == 0) begin
        cm_nak_sent = 1'b1;
        nak_count++;
        rewind_req = 1'b1;
        rewind_seq = int'(rx_ack_seq);
        nak_delay  = $urandom_range(12, 0);
      end else begin
        nak_delay--;
      end
    end
  endtask

  // Cycle model of link control, checker and unpacker. A flit whose beat 1 is
  // presented in cycle t is decided in cycle t+2 and seen at the outputs in
  // cycle t+3. A beat to the unpacker in cycle t leaves it in cycle t+2.

  // Expected outputs of the next cycle
  bit e_good;
  logic [2:0] e_type;
  bit e_linkup;
  bit e_initack;
  bit e_ackv;
  logic [9:0] e_ack;
  bit e_nak;
  bit e_rcv;
  logic [15:0] e_mask;
  logic [127:0] e_cnt;
  bit e_syncv;
  logic [207:0] e_sync;
  bit e_initv;
  logic [103:0] e_res;
  logic [12:0] e_shared;
  bit e_ruv;
  bit e_rub;
  logic [1023:0] e_rud;
  logic [29:0] e_ruk;
  bit e_evcrc;
  bit e_evseq;
  bit e_upv;
  logic [7:0] e_slotv;
  logic [23:0] e_vc;
  logic [7:0] e_pool;
  logic [7:0] e_som;
  logic [7:0] e_eom;
  logic [1023:0] e_slots;
  bit e_mal;
  bit e_abort;
  int e_dcnt[16];
  bit e_peer;

  // Model state
  int m_state;
  int m_quiet;
  bit m_failed;
  logic [9:0] m_expected;
  bit m_nak_sent;
  bit m_nak_pending;
  bit m_b0_valid;
  logic [1023:0] m_b0;
  bit m_p0_valid;
  logic [2047:0] m_p0;
  bit m_p1_valid;
  logic [2047:0] m_p1;
  logic [1023:0] m_ru_b1;
  bit m_u1_valid;
  bit m_u1_beat;
  logic [1023:0] m_u1_data;
  logic [29:0] m_u1_kinds;
  bit m_in;
  int m_left;
  int m_strb;
  logic [2:0] m_vc;
  bit m_pool;
  bit m_dis;
  logic [2:0] m_hvc;
  bit m_hpool;

  function automatic bit m_open(input int state);
    return state == LS_ACKED || state == LS_UP;
  endfunction

  task automatic model_reset();
    m_state = LS_FLUSH;
    m_quiet = 0;
    m_failed = 0;
    m_expected = '0;
    m_nak_sent = 0;
    m_nak_pending = 0;
    m_b0_valid = 0;
    m_p0_valid = 0;
    m_p1_valid = 0;
    m_u1_valid = 0;
    m_in = 0;
    m_left = 0;
    m_strb = 0;
    m_dis = 0;
    m_hvc = '0;
    m_hpool = 0;
    e_abort = 0;
    for (int i = 0; i < 16; i++) e_dcnt[i] = 0;
    e_good  = 0;
    e_ackv  = 0;
    e_rcv   = 0;
    e_syncv = 0;
    e_initv = 0;
    e_ruv   = 0;
    e_rub   = 0;
    e_evcrc = 0;
    e_evseq = 0;
    e_upv   = 0;
    e_slotv = '0;
    e_mal   = 0;
    e_peer  = 0;
  endtask

  // Parse one beat in slot order. A message found bad loses every slot it
  // has in this beat, and one carried in from an earlier beat is aborted.
  // Each dropped slot is charged to the pair of the last header before it.
  int m_cur[$];
  bit m_cur_carried;

  task automatic model_drop(input logic [2:0] vc, input bit pool);
    e_dcnt[2*vc+pool]++;
  endtask

  task automatic model_bad();
    e_mal = 1;
    foreach (m_cur[i]) begin
      e_slotv[m_cur[i]] = 0;
      model_drop(m_vc, m_pool);
    end
    m_cur.delete();
    if (m_cur_carried) e_abort = 1;
    m_in  = 0;
    m_dis = 1;
  endtask

  task automatic model_parse(input bit beat, input logic [1023:0] data, input logic [29:0] kinds);
    logic [1:0] kind;
    logic [127:0] slot;
    int idx;
    int len;
    int nstrb;
    e_slotv = '0;
    e_som   = '0;
    e_eom   = '0;
    e_mal   = 0;
    e_abort = 0;
    for (int i = 0; i < 16; i++) e_dcnt[i] = 0;
    m_cur.delete();
    m_cur_carried = m_in;
    for (int s = 0; s < 8; s++) begin
      idx  = 8 * beat + s;
      kind = (idx == 0) ? SK_EMPTY : kinds[2*(idx-1)+:2];
      slot = data[128*s+:128];
      if (kind == SK_HDR) begin
        if (m_in) model_bad();
        m_cur_carried = 0;
        m_cur.delete();
        m_dis = 0;
        m_hvc = slot[4:2];
        m_hpool = slot[5];
        len = int'(slot[10:6]);
        if (len > 16) begin
          e_mal = 1;
          m_in  = 0;
          m_dis = 1;
          model_drop(m_hvc, m_hpool);
        end else begin
          nstrb = slot[11] ? (len > 8 ? 2 : 1) : 0;
          m_vc = slot[4:2];
          m_pool = slot[5];
          e_slotv[s] = 1;
          e_som[s] = 1;
          m_left = nstrb + len;
          m_strb = nstrb;
          m_in = (m_left != 0);
          e_eom[s] = !m_in;
          if (m_in) m_cur.push_back(s);
        end
      end else if (kind != SK_EMPTY) begin
        if (!m_in) begin
          if (!m_dis) e_mal = 1;
          m_dis = 1;
          model_drop(m_hvc, m_hpool);
        end else if ((kind == SK_STRB) != (m_strb > 0)) begin
          model_drop(m_vc, m_pool);
          model_bad();
        end else begin
          e_slotv[s] = 1;
          m_cur.push_back(s);
          m_left--;
          if (kind == SK_STRB) m_strb--;
          if (m_left == 0) begin
            e_eom[s] = 1;
            m_in = 0;
            m_cur.delete();
          end
        end
      end
      e_vc[3*s+:3] = m_vc;
      e_pool[s] = m_pool;
    end
  endtask

  task automatic model_step(input bit nak_sent, input bit fail_in, input bit restart_in,
                            input logic [15:0] quiet_cfg, input bit beat_valid, input bit beat_sof,
                            input logic [1023:0] beat_data);
    // Outputs of this cycle
    bit c_good = e_good;
    logic [2:0] c_type = e_type;
    bit c_linkup = e_linkup;
    bit c_initack = e_initack;
    bit c_ruv = e_ruv;
    bit c_rub = e_rub;
    logic [1023:0] c_rud = e_rud;
    logic [29:0] c_ruk = e_ruk;
    int c_state = m_state;
    bit c_flush = (m_state == LS_FLUSH);
    bit c_open = m_open(m_state) && !c_flush;
    bit peer_reset;
    bit good;
    logic [2047:0] f;
    logic [9:0] diff;
    bit accept;
    bit gap;
    logic [7:0] lane;

    // Link control
    peer_reset = (c_state == LS_UP) && c_good && c_type == FT_INIT && !c_initack;
    e_peer = peer_reset;
    if (fail_in) m_failed = 1;
    if (fail_in || restart_in || peer_reset) begin
      m_state = LS_FLUSH;
    end else begin
      case (c_state)
        LS_FLUSH: begin
          m_state = LS_QUIET;
          m_quiet = int'(quiet_cfg);
        end
        LS_QUIET: begin
          if (m_quiet <= 1) m_state = LS_WAIT;
          else m_quiet--;
        end
        LS_WAIT: begin
          if (c_good && c_type == FT_INIT) m_state = c_initack ? LS_UP : LS_ACKED;
        end
        LS_ACKED: begin
          if (c_good && ((c_type == FT_INIT && c_initack) || c_linkup)) m_state = LS_UP;
        end
        default: ;
      endcase
      if (m_state == LS_UP && c_state != LS_UP) m_failed = 0;
    end

    // Decide the flit completed two cycles ago
    e_good = 0;
    e_ackv = 0;
    e_rcv = 0;
    e_syncv = 0;
    e_initv = 0;
    e_evcrc = 0;
    e_evseq = 0;
    accept = 0;
    gap = 0;
    if (m_p1_valid) begin
      f = m_p1;
      good = (flit_crc(f) == f[127:96]);
      e_evcrc = !good;
      if (good) begin
        e_good = 1;
        e_type = f[2:0];
        e_linkup = f[3];
        e_initack = f[4];
        if (f[2:0] == FT_INIT) begin
          e_initv = 1;
          for (int v = 0; v < 8; v++) e_res[13*v+:13] = f[128+16*v+:13];
          e_shared = f[256+:13];
        end
        if (c_open && (f[2:0] == FT_DATA || f[2:0] == FT_IDLE || f[2:0] == FT_CREDIT)) begin
          e_ackv = 1;
          e_ack  = f[27:18];
          e_nak  = f[5];
          e_rcv  = 1;
          for (int i = 0; i < 16; i++) begin
            lane = (f[2:0] == FT_CREDIT) ? f[128+8*i+:8] : 8'd0;
            if (lane != 0) begin
              e_mask[i] = 1;
              e_cnt[8*i+:8] = lane;
            end else if (cu_index(f[44:32]) == i) begin
              e_mask[i] = 1;
              e_cnt[8*i+:8] = f[44:37];
            end else if (cu_index(f[57:45]) == i) begin
              e_mask[i] = 1;
              e_cnt[8*i+:8] = f[57:50];
            end else begin
              e_mask[i] = 0;
              e_cnt[8*i+:8] = 8'd0;
            end
          end
        end
        if (c_open && f[2:0] == FT_SYNC) begin
          e_syncv = 1;
          for (int i = 0; i < 16; i++) e_sync[13*i+:13] = f[128+16*i+:13];
        end
        if (c_open && f[2:0] == FT_DATA) begin
          diff = f[17:8] - m_expected;
          accept = (diff == 0);
          gap = !accept && !diff[9];
        end
      end
    end
    e_evseq = gap;

    // Expected number and NAK state
    if (c_flush) begin
      m_expected = '0;
      m_nak_sent = 0;
      m_nak_pending = 0;
    end else begin
      // A NAK sent in the cycle the expected flit is taken still clears
      if (gap && !m_nak_sent) m_nak_pending = 1;
      else if (nak_sent) m_nak_pending = 0;
      if (accept) begin
        m_expected++;
        m_nak_sent = 0;
      end else if (gap) begin
        m_nak_sent = 1;
      end
    end

    // Beats toward the unpacker
    if (accept) begin
      e_ruv   = 1;
      e_rub   = 0;
      e_rud   = f[1023:0];
      e_ruk   = f[93:64];
      m_ru_b1 = f[2047:1024];
    end else if (c_ruv && !c_rub && !c_flush) begin
      e_ruv = 1;
      e_rub = 1;
      e_rud = m_ru_b1;
    end else begin
      e_ruv = 0;
      e_rub = 0;
    end

    // Beat alignment
    m_p1_valid = m_p0_valid;
    m_p1 = m_p0;
    m_p0_valid = 0;
    if (beat_valid && beat_sof) begin
      m_b0_valid = 1;
      m_b0 = beat_data;
    end else if (beat_valid && m_b0_valid) begin
      m_p0_valid = 1;
      m_p0 = {beat_data, m_b0};
      m_b0_valid = 0;
    end

    // Unpacker
    e_upv   = 0;
    e_slotv = '0;
    e_mal   = 0;
    e_abort = 0;
    for (int i = 0; i < 16; i++) e_dcnt[i] = 0;
    if (c_flush) begin
      m_in  = 0;
      m_dis = 0;
    end else if (m_u1_valid) begin
      model_parse(m_u1_beat, m_u1_data, m_u1_kinds);
      e_upv   = 1;
      e_slots = m_u1_data;
    end
    m_u1_valid = c_ruv && !c_flush;
    m_u1_beat  = c_rub;
    m_u1_data  = c_rud;
    m_u1_kinds = c_ruk;

    // Nothing of the old session shows in the flush cycle
    if (m_state == LS_FLUSH) begin
      e_ackv  = 0;
      e_rcv   = 0;
      e_syncv = 0;
      e_initv = 0;
      e_ruv   = 0;
      e_upv   = 0;
      e_slotv = '0;
      e_mal   = 0;
      e_abort = 0;
      for (int i = 0; i < 16; i++) e_dcnt[i] = 0;
    end
  endtask

  // Compare the outputs of this cycle with the model
  task automatic compare_outputs();
    bit rx_open;
    rx_open = m_open(m_state);
    check(lc_up === (m_state == LS_UP), $sformatf("lc_up %b", lc_up));
    check(lc_initializing === (m_state != LS_UP), "lc_initializing");
    check(lc_send_init === (m_state != LS_UP), "lc_send_init");
    check(lc_init_ack === (m_state == LS_ACKED), $sformatf("lc_init_ack %b", lc_init_ack));
    check(lc_rx_open === rx_open, $sformatf("lc_rx_open %b", lc_rx_open));
    check(lc_flush === (m_state == LS_FLUSH), $sformatf("lc_flush %b", lc_flush));
    check(lc_failed === m_failed, $sformatf("lc_failed %b", lc_failed));
    check(ev_peer_reset === e_peer, "ev_peer_reset");

    check(rx_flit_good === e_good, $sformatf("rx_flit_good %b", rx_flit_good));
    if (e_good && rx_flit_good) begin
      check({rx_flit_type, rx_flit_linkup, rx_flit_init_ack} === {e_type, e_linkup, e_initack},
            "flit type or flags");
    end
    check(pr_ack_valid === e_ackv, $sformatf("pr_ack_valid %b", pr_ack_valid));
    if (e_ackv && pr_ack_valid) check({pr_ack_seq, pr_nak} === {e_ack, e_nak}, "ack or NAK");
    check(rc_valid === e_rcv, "rc_valid");
    if (e_rcv && rc_valid) begin
      check(rc_mask === e_mask, $sformatf("rc_mask %h, expected %h", rc_mask, e_mask));
      check(rc_cnt === e_cnt, "rc_cnt");
    end
    check(rc_sync_valid === e_syncv, "rc_sync_valid");
    if (e_syncv && rc_sync_valid) check(rc_sync_cnt === e_sync, "rc_sync_cnt");
    check(rc_init_valid === e_initv, "rc_init_valid");
    if (e_initv && rc_init_valid) begin
      check({rc_init_res, rc_init_shared} === {e_res, e_shared}, "init sizes");
    end
    check(ru_valid === e_ruv, $sformatf("ru_valid %b", ru_valid));
    if (e_ruv && ru_valid) begin
      check(ru_beat === e_rub, "ru_beat");
      check(ru_data === e_rud, "ru_data");
      check(ru_kinds === e_ruk, "ru_kinds");
    end
    check(rx_ack_seq === m_expected, $sformatf(
          "rx_ack_seq %0d, expected %0d", rx_ack_seq, m_expected));
    check(rx_nak_pending === m_nak_pending, "rx_nak_pending");
    check(ev_crc === e_evcrc, $sformatf("ev_crc %b", ev_crc));
    check(ev_seq === e_evseq, $sformatf("ev_seq %b", ev_seq));

    check(up_valid === e_upv, $sformatf("up_valid %b", up_valid));
    check(ev_malformed === e_mal, $sformatf("ev_malformed %b", ev_malformed));
    check(ev_nofit === 1'b0, "ev_nofit with room");
    check(up_abort === (e_upv && e_abort), $sformatf("up_abort %b", up_abort));
    for (int i = 0; i < 16; i++) begin
      check(up_drop_mask[i] === (e_upv && e_dcnt[i] != 0), $sformatf(
            "up_drop_mask[%0d] %b, expected %0d dropped", i, up_drop_mask[i], e_dcnt[i]));
      if (up_drop_mask[i] && e_dcnt[i] != 0)
        check(int'(up_drop_cnt[4*i+:4]) == e_dcnt[i], $sformatf(
              "pair %0d: %0d slots dropped, expected %0d", i, up_drop_cnt[4*i+:4], e_dcnt[i]));
    end
    if (e_upv && up_valid) begin
      check(up_slot_valid === e_slotv, $sformatf(
            "up_slot_valid %b, expected %b", up_slot_valid, e_slotv));
      for (int s = 0; s < 8; s++) begin
        if (e_slotv[s] && up_slot_valid[s]) begin
          check(
              {up_slot_vc[3*s+:3], up_slot_pool[s], up_slot_som[s], up_slot_eom[s]} ===
                {e_vc[3*s+:3], e_pool[s], e_som[s], e_eom[s]},
              $sformatf("slot %0d marks", s));
          check(up_slots[128*s+:128] === e_slots[128*s+:128], $sformatf("slot %0d data", s));
        end
      end
    end
  endtask

  // Every valid output is low in reset
  task automatic compare_reset();
    check(
        {rx_flit_good, pr_ack_valid, rc_valid, rc_sync_valid, rc_init_valid, ru_valid,
           up_valid, up_slot_valid, ev_crc, ev_seq, ev_malformed, up_abort, up_drop_mask,
           ev_nofit, rx_nak_pending, lc_up,
           lc_rx_open, ev_peer_reset} === '0,
        "a valid output is set in reset");
  endtask

  // Event counters for the scenario checks

  int n_ev_crc;
  int n_ev_seq;
  int n_nak_rise;
  int n_ru_beat0;
  int n_ack;
  int n_sync;
  int n_init;
  int n_peer_reset;
  int n_malformed;
  int n_flush;
  bit nak_pending_last;

  task automatic count_events();
    n_ev_crc += ev_crc;
    n_ev_seq += ev_seq;
    n_nak_rise += (rx_nak_pending && !nak_pending_last);
    n_ru_beat0 += (ru_valid && !ru_beat);
    n_ack += pr_ack_valid;
    n_sync += rc_sync_valid;
    n_init += rc_init_valid;
    n_peer_reset += ev_peer_reset;
    n_malformed += ev_malformed;
    n_flush += lc_flush;
    nak_pending_last = rx_nak_pending;
  endtask

  // Received slot stream against the sent one

  typedef struct packed {
    logic [2:0] vc;
    logic pool;
    logic som;
    logic eom;
    logic [127:0] data;
  } slot_rec_t;

  slot_rec_t sent_slots[$];
  bit stream_on;
  int stream_checked;

  task automatic check_stream();
    slot_rec_t got;
    slot_rec_t want;
    if (!stream_on || !up_valid) return;
    for (int s = 0; s < 8; s++) begin
      if (up_slot_valid[s]) begin
        got = '{
            up_slot_vc[3*s+:3],
            up_slot_pool[s],
            up_slot_som[s],
            up_slot_eom[s],
            up_slots[128*s+:128]
        };
        if (sent_slots.size() == 0) begin
          fail("unpacker delivered a slot that was never sent");
        end else begin
          want = sent_slots.pop_front();
          stream_checked++;
          check(got === want, $sformatf(
                "stream slot %0d: vc %0d som %b eom %b, expected vc %0d som %b eom %b",
                stream_checked,
                got.vc,
                got.som,
                got.eom,
                want.vc,
                want.som,
                want.eom
                ));
        end
      end
    end
  endtask

  // Main clock process: compare, drive, then advance the model

  always @(negedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: %0d cycles", CYCLE_LIMIT);
      $display("tb_rx: %0d checks, %0d errors", checks, errors + 1);
      $fatal(1);
    end
    // Skip the edge at time zero, which may come before the reset has acted
    if (cycle > 1 && rst_n) begin
      compare_outputs();
      count_events();
      check_stream();
    end else if (cycle > 1) begin
      compare_reset();
      nak_pending_last = 1'b0;
    end
    drive_inputs();
    if (!rst_n) model_reset();
    else
      model_step(cm_nak_sent, rp_link_fail, cfg_restart, cfg_init_quiet, pcs_rx_valid, pcs_rx_sof,
                 pcs_rx_data);
  end

  // Sender of data flits: messages packed into a slot stream, stored by
  // sequence number for resending

  logic [1:0] gen_kind_q[$];
  logic [127:0] gen_data_q[$];
  slot_rec_t gen_rec_q[$];
  logic [29:0] st_kinds[1024];
  logic [1919:0] st_payload[1024];
  logic [9:0] tx_next;
  logic [9:0] tx_high;
  bit tx_linkup;
  int accepted_base;
  int payload_slots;
  logic [9:0] stall_ack;
  int stall_count;

  task automatic gen_message();
    logic [127:0] hdr;
    int len;
    bit partial;
    int nstrb;
    logic [2:0] vc;
    bit pool;
    int total;
    hdr  = {$urandom(), $urandom(), $urandom(), $urandom()};
    vc   = 3'($urandom_range(7, 0));
    pool = 1'($urandom_range(1, 0));
    case ($urandom_range(
        3, 0
    ))
      0: len = 0;
      1: len = 4;
      2: len = 16;
      default: len = $urandom_range(16, 0);
    endcase
    partial = (len > 0) && ($urandom_range(3, 0) == 0);
    nstrb = partial ? (len > 8 ? 2 : 1) : 0;
    hdr[4:2] = vc;
    hdr[5] = pool;
    hdr[10:6] = 5'(len);
    hdr[11] = partial;
    total = 1 + nstrb + len;
    for (int k = 0; k < total; k++) begin
      logic [127:0] d;
      d = (k == 0) ? hdr : {$urandom(), $urandom(), $urandom(), $urandom()};
      gen_kind_q.push_back(k == 0 ? SK_HDR : (k <= nstrb ? SK_STRB : SK_DATA));
      gen_data_q.push_back(d);
      gen_rec_q.push_back('{vc, pool, k == 0, k == total - 1, d});
    end
  endtask

  // Fill one data flit from the slot stream, sometimes closing it early
  task automatic build_data_flit(input logic [9:0] seq);
    logic [29:0] kinds;
    logic [1919:0] payload;
    int limit;
    bit skip;
    kinds   = '0;
    payload = rand_payload();
    limit   = ($urandom_range(3, 0) == 0) ? $urandom_range(15, 0) : 15;
    while (stream_on && gen_kind_q.size() < 15) gen_message();
    // Loop to a variable bound, which the simulator does not unroll
    for (int s = 1; s <= payload_slots; s++) begin
      skip = (gen_kind_q.size() > 0 && gen_kind_q[0] == SK_HDR && $urandom_range(9, 0) == 0);
      if (s <= limit && gen_kind_q.size() > 0 && !skip) begin
        kinds[2*(s-1)+:2] = gen_kind_q.pop_front();
        payload[128*(s-1)+:128] = gen_data_q.pop_front();
        sent_slots.push_back(gen_rec_q.pop_front());
      end
    end
    st_kinds[seq]   = kinds;
    st_payload[seq] = payload;
  endtask

  function automatic logic [2047:0] data_flit(input logic [9:0] seq);
    logic [12:0] cu0;
    logic [12:0] cu1;
    bit nak;
    logic [9:0] ack;
    cu0 = rand_cu(-1);
    cu1 = rand_cu(cu_index(cu0));
    nak = ($urandom_range(7, 0) == 0);
    ack = 10'($urandom_range(1023, 0));
    return make_flit(
        FT_DATA, tx_linkup, 1'b0, nak, seq, ack, cu0, cu1, st_kinds[seq], st_payload[seq]
    );
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_drain();
    while (beat_sof_q.size() > 0) @(posedge clk);
    wait_cycles(8);
  endtask

  // Send the next data flit of the go-back-N sender
  task automatic send_next_data(input int corrupt_pct, input int dup_pct);
    logic [2047:0] f;
    logic [9:0] seq;
    // Let the driver catch up, so that a stalled receiver ends on the watchdog
    while (beat_sof_q.size() > 32) @(posedge clk);

    if (rewind_req) begin
      rewind_req = 1'b0;
      tx_next = 10'(rewind_seq);
    end

    // Resend from the expected number when the receiver makes no progress,
    // as the replay timeout would, and never run 512 flits ahead of it
    if (rx_ack_seq != stall_ack) begin
      stall_ack   = rx_ack_seq;
      stall_count = 0;
    end else if (rx_ack_seq != tx_high) begin
      stall_count++;
    end
    if (stall_count > 60 || 10'(tx_high - rx_ack_seq) >= 10'd480) begin
      stall_count = 0;
      tx_next = rx_ack_seq;
    end
    if (dup_pct > 0 && $urandom_range(99, 0) < dup_pct) begin
      seq = 10'($urandom_range(4, 1));
      if (n_ru_beat0 - accepted_base >= int'(seq)) push_flit(data_flit(rx_ack_seq - seq));
      return;
    end
    if (tx_next == tx_high) begin
      build_data_flit(tx_high);
      tx_high++;
    end
    f = data_flit(tx_next);
    tx_next++;
    if ($urandom_range(99, 0) < corrupt_pct) f[$urandom_range(2047, 0)] ^= 1'b1;
    push_flit(f);
  endtask

  // Run until every stored flit is taken, resending from the expected number
  task automatic settle_sender();
    int rounds;
    rounds = 0;
    wait_drain();
    while ((rx_ack_seq != tx_high || rx_nak_pending) && rounds < 50) begin
      rewind_req = 1'b0;
      tx_next = rx_ack_seq;
      while (tx_next != tx_high) send_next_data(0, 0);
      wait_drain();
      rounds++;
    end
    check(rx_ack_seq == tx_high, $sformatf(
          "sender did not settle: expected %0d, sent %0d", rx_ack_seq, tx_high));
  endtask

  // Send the rest of the open message so the stream ends on a message boundary
  task automatic finish_stream();
    bit was_on;
    was_on = stream_on;
    stream_on = 0;
    while (gen_kind_q.size() > 0) send_next_data(0, 0);
    stream_on = was_on;
  endtask

  // Link bring-up as seen from the peer

  task automatic bring_up();
    wait_cycles(int'(cfg_init_quiet) + 8);
    repeat (3) push_flit(make_ctrl(FT_INIT, 1'b0, 1'b0));
    wait_drain();
    check(lc_rx_open && lc_init_ack && !lc_up, "peer init opens the receiver");
    push_flit(make_ctrl(FT_INIT, 1'b0, 1'b1));
    wait_drain();
    check(lc_up, "init-ack brings the link up");
    check(rx_ack_seq == 10'd0, "expected number restarts at zero");
    tx_next = '0;
    tx_high = '0;
    tx_linkup = 1'b1;
    accepted_base = n_ru_beat0;
  endtask

  task automatic sync_sender();
    tx_next = rx_ack_seq;
    tx_high = rx_ack_seq;
    tx_linkup = 1'b1;
    accepted_base = n_ru_beat0;
  endtask

  task automatic do_reset(input int cycles);
    @(posedge clk);
    req_reset = 1'b1;
    wait_cycles(cycles);
    req_reset = 1'b0;
    beat_sof_q.delete();
    beat_data_q.delete();
    rewind_req = 1'b0;
  endtask

  // Scenarios

  task automatic test_bring_up();
    int flush_seen;
    $display("tb_rx: reset, quiet period and init exchange");
    cfg_init_quiet = 16'd200;
    do_reset(5);
    // Look just after the release, since the flush cycle ends at the next edge
    @(negedge clk);
    #1;
    check(rst_n && lc_flush && !lc_rx_open && !lc_up, "flush in the first cycle after reset");
    flush_seen = n_flush;
    wait_cycles(2);
    check(n_flush == flush_seen && !lc_flush, "flush lasts one cycle");
    // Init and link-up flits inside the quiet period are ignored
    repeat (20) push_flit(make_ctrl(FT_INIT, 1'b0, 1'b0));
    repeat (10) push_flit(make_ctrl(FT_IDLE, 1'b1, 1'b0));
    wait_drain();
    check(!lc_rx_open && !lc_up, "flits in the quiet period are ignored");
    wait_cycles(200);
    // Link-up flits before the peer's init are ignored
    repeat (4) push_flit(make_ctrl(FT_IDLE, 1'b1, 1'b0));
    wait_drain();
    check(!lc_rx_open && !lc_up, "link-up flit before the peer's init is ignored");
    repeat (2) push_flit(make_ctrl(FT_INIT, 1'b0, 1'b0));
    wait_drain();
    check(lc_rx_open && lc_init_ack && !lc_up, "peer init opens the receiver");
    push_flit(make_ctrl(FT_INIT, 1'b0, 1'b1));
    wait_drain();
    check(lc_up && !lc_init_ack, "init-ack brings the link up");
  endtask

  task automatic test_link_events();
    int peer_before;
    $display("tb_rx: link-up bit, peer reset, stale init-ack, failure, restart");
    // Restart, then come up on a link-up flit
    cfg_init_quiet = 16'd40;
    @(posedge clk);
    req_restart = 1'b1;
    wait_cycles(3);
    check(!lc_up && !lc_rx_open, "restart re-initializes");
    wait_cycles(50);
    push_flit(make_ctrl(FT_INIT, 1'b0, 1'b0));
    push_flit(make_ctrl(FT_IDLE, 1'b1, 1'b0));
    wait_drain();
    check(lc_up, "link-up flit brings an open side up");

    // Stale init-ack while up
    repeat (4) push_flit(make_ctrl(FT_INIT, 1'b0, 1'b1));
    wait_drain();
    check(lc_up, "init-ack while up is ignored");

    // Peer reset
    peer_before = n_peer_reset;
    push_flit(make_ctrl(FT_INIT, 1'b0, 1'b0));
    wait_drain();
    check(n_peer_reset == peer_before + 1 && !lc_up, "init while up is a peer reset");
    wait_cycles(50);
    push_flit(make_ctrl(FT_INIT, 1'b0, 1'b1));
    wait_drain();
    check(lc_up, "peer's first init with init-ack set brings the link up");

    // Link failure
    @(posedge clk);
    req_fail = 1'b1;
    wait_cycles(3);
    check(lc_failed && !lc_up, "failure re-initializes and is reported");
    wait_cycles(60);
    push_flit(make_ctrl(FT_INIT, 1'b0, 1'b0));
    wait_drain();
    check(lc_failed && lc_rx_open, "failure stays reported while initializing");
    push_flit(make_ctrl(FT_DATA, 1'b1, 1'b0));
    wait_drain();
    check(!lc_failed && lc_up, "failure clears when the link comes up");
    check(rx_ack_seq == 10'd1, "data flit that brings the link up is taken");
    sync_sender();
  endtask

  task automatic test_alignment();
    int crc_before;
    logic [9:0] seq_before;
    logic [2047:0] f;
    $display("tb_rx: beat alignment, stray beats and bad CRC");
    stream_on  = 1;
    crc_before = n_ev_crc;

    // Stray beat 1 with no beat 0 is dropped
    push_beat(1'b0, {32{$urandom()}});
    send_next_data(0, 0);

    // Stray beat without sof between beat 0 and beat 1
    if (tx_next == tx_high) begin
      build_data_flit(tx_high);
      tx_high++;
    end
    f = data_flit(tx_next);
    push_beat(1'b1, f[1023:0]);
    push_beat(1'b0, {32{$urandom()}});
    push_beat(1'b0, f[2047:1024]);
    wait_drain();
    check(n_ev_crc == crc_before + 1, "stray beat inside a flit fails its CRC");
    push_flit(f);
    tx_next++;

    // Stray sof beat restarts the flit
    send_next_data(0, 0);
    if (tx_next == tx_high) begin
      build_data_flit(tx_high);
      tx_high++;
    end
    f = data_flit(tx_next);
    push_beat(1'b1, {32{$urandom()}});
    push_flit(f);
    tx_next++;
    wait_drain();
    check(n_ev_crc == crc_before + 1, "sof realigns without a CRC error");

    // Corrupted flits
    repeat (6) begin
      f = make_ctrl(FT_IDLE, 1'b1, 1'b0);
      f[$urandom_range(2047, 0)] ^= 1'b1;
      push_flit(f);
    end
    wait_drain();
    check(n_ev_crc == crc_before + 7, "every corrupted flit is counted");
    seq_before = rx_ack_seq;
    settle_sender();
    finish_stream();
    settle_sender();
  endtask

  // Re-initialize after traffic without a reset, by restart or by the peer
  task automatic test_reinit_after_traffic(input bit by_peer);
    int flush_before;
    $display("tb_rx: %s after traffic, expected number %0d", by_peer ? "peer reset" : "restart",
             rx_ack_seq);
    check(rx_ack_seq != 10'd0, "traffic moved the expected number");
    flush_before = n_flush;
    if (by_peer) begin
      push_flit(make_ctrl(FT_INIT, 1'b0, 1'b0));
      wait_drain();
    end else begin
      // Restart with data flits still arriving
      repeat (6) send_next_data(0, 0);
      wait_cycles($urandom_range(14, 4));
      @(posedge clk);
      req_restart = 1'b1;
      wait_cycles(3);
      beat_sof_q.delete();
      beat_data_q.delete();
    end
    check(n_flush == flush_before + 1 && !lc_up, "link re-initializes");
    stream_on = 0;
    sent_slots.delete();
    gen_kind_q.delete();
    gen_data_q.delete();
    gen_rec_q.delete();
    bring_up();
    stream_on = 1;
    repeat (40) send_next_data(2, 2);
    settle_sender();
    finish_stream();
    settle_sender();
    check(sent_slots.size() == 0, "stream after re-initialization delivered");
  endtask

  task automatic test_reset_mid_flit(input int reset_cycles);
    logic [2047:0] f;
    $display("tb_rx: reset between beat 0 and beat 1, %0d cycles", reset_cycles);
    stream_on = 0;
    sent_slots.delete();
    gen_kind_q.delete();
    gen_data_q.delete();
    gen_rec_q.delete();
    f = make_ctrl(FT_INIT, 1'b0, 1'b0);
    gap_pct = 0;
    push_beat(1'b1, f[1023:0]);
    wait_drain();
    cfg_init_quiet = 16'd30;
    do_reset(reset_cycles);
    push_beat(1'b0, f[2047:1024]);
    wait_drain();
    bring_up();
    gap_pct = 20;
  endtask

  task automatic test_sequence();
    int seq_before;
    int nak_before;
    int ru_before;
    int ack_before;
    logic [9:0] hole;
    $display("tb_rx: gap, one NAK, duplicates");
    stream_on = 1;
    repeat (6) send_next_data(0, 0);
    wait_drain();

    // Drop one flit and send four after it
    seq_before = n_ev_seq;
    nak_before = n_nak_rise;
    nak_delay = 1000;
    hole = tx_next;
    build_data_flit(tx_high);
    tx_high++;
    tx_next++;
    repeat (4) send_next_data(0, 0);
    wait_drain();
    check(n_ev_seq == seq_before + 4, "every flit past the gap is reported");
    check(n_nak_rise == nak_before + 1 && rx_nak_pending, "one NAK for the gap");
    check(rx_ack_seq == hole, "expected number waits at the gap");

    // NAK is held until sent, and no second NAK before the expected flit
    nak_delay = 0;
    wait_cycles(4);
    check(!rx_nak_pending, "NAK clears once sent");
    rewind_req = 1'b0;
    tx_next = hole + 10'd2;
    repeat (2) send_next_data(0, 0);
    wait_drain();
    check(n_nak_rise == nak_before + 1, "no second NAK for the same expected flit");

    // Duplicates of accepted flits: dropped silently, acks still forwarded
    tx_next = hole;
    repeat (5) send_next_data(0, 0);
    wait_drain();
    seq_before = n_ev_seq;
    ru_before  = n_ru_beat0;
    ack_before = n_ack;
    for (int k = 1; k <= 4; k++) push_flit(data_flit(tx_next - 10'(k)));
    wait_drain();
    check(n_ev_seq == seq_before && n_ru_beat0 == ru_before, "duplicates dropped silently");
    check(n_ack == ack_before + 4, "duplicates still carry their acks and credits");

    // Far from the expected number: the 512 before it are duplicates, the
    // 511 after it are gaps
    seq_before = n_ev_seq;
    ru_before  = n_ru_beat0;
    push_flit(data_flit(rx_ack_seq - 10'd300));
    push_flit(data_flit(rx_ack_seq - 10'd512));
    push_flit(data_flit(rx_ack_seq - 10'd257));
    wait_drain();
    check(n_ev_seq == seq_before && n_ru_beat0 == ru_before, "far duplicates dropped silently");
    push_flit(data_flit(rx_ack_seq + 10'd300));
    push_flit(data_flit(rx_ack_seq + 10'd511));
    push_flit(data_flit(rx_ack_seq + 10'd256));
    wait_drain();
    check(n_ev_seq == seq_before + 3 && n_ru_beat0 == ru_before, "far gaps reported");
    settle_sender();
    finish_stream();
    settle_sender();
  endtask

  task automatic test_credit_flits();
    int sync_before;
    int syncs_sent;
    $display("tb_rx: credit, sync, idle and init flits while up");
    sync_before = n_sync;
    syncs_sent  = 0;
    repeat (40) begin
      case ($urandom_range(
          4, 0
      ))
        0: push_flit(make_ctrl(FT_IDLE, 1'b1, 1'b0));
        1: push_flit(make_ctrl(FT_CREDIT, 1'b1, 1'b0));
        2: begin
          push_flit(make_ctrl(FT_SYNC, 1'b1, 1'b0));
          syncs_sent++;
        end
        3: push_flit(make_ctrl(FT_INIT, 1'b0, 1'b1));
        default: send_next_data(0, 0);
      endcase
    end
    wait_drain();
    check(n_sync == sync_before + syncs_sent, "every sync flit is forwarded");
    check(lc_up, "link stays up through control flits");
    settle_sender();
    finish_stream();
    settle_sender();
  endtask

  task automatic test_random_traffic(input int flits);
    $display("tb_rx: random traffic, %0d flits, corruption, duplicates, NAKs", flits);
    stream_on = 1;
    for (int i = 0; i < flits; i++) begin
      case ($urandom_range(
          9, 0
      ))
        0: push_flit(make_ctrl(FT_IDLE, 1'b1, 1'b0));
        1: push_flit(make_ctrl($urandom_range(1, 0) == 1 ? FT_CREDIT : FT_SYNC, 1'b1, 1'b0));
        default: send_next_data(3, 5);
      endcase
      if (beat_sof_q.size() > 16) wait_cycles(8);
    end
    settle_sender();
    finish_stream();
    settle_sender();
    wait_cycles(10);
    check(sent_slots.size() == 0, $sformatf("%0d sent slots never delivered", sent_slots.size()));
  endtask

  // Malformed kind sequences and headers, with good CRCs. Flit slot s sits at
  // payload bits [128(s-1)+127:128(s-1)].
  task automatic send_raw_data(input logic [29:0] kinds, input logic [1919:0] payload);
    st_kinds[tx_high]   = kinds;
    st_payload[tx_high] = payload;
    push_flit(data_flit(tx_high));
    tx_high++;
    tx_next = tx_high;
  endtask

  function automatic logic [127:0] header(input int vc, input int len, input bit partial);
    /* verilator no_inline_task */
    logic [127:0] h;
    h = {$urandom(), $urandom(), $urandom(), $urandom()};
    h[4:2] = 3'(vc);
    h[10:6] = 5'(len);
    h[11] = partial;
    return h;
  endfunction

  task automatic test_malformed();
    logic [29:0] kinds;
    logic [1919:0] payload;
    int mal_before;
    $display("tb_rx: malformed kinds and headers");
    stream_on = 0;
    mal_before = n_malformed;

    // Header with LEN over 16
    kinds = '0;
    payload = rand_payload();
    kinds[1:0] = SK_HDR;
    payload[128*(1-1)+:128] = header(2, 17, 0);
    kinds[3:2] = SK_DATA;
    send_raw_data(kinds, payload);

    // Data outside a message
    kinds = '0;
    kinds[5:4] = SK_DATA;
    send_raw_data(kinds, rand_payload());

    // Header inside a message
    kinds = '0;
    payload = rand_payload();
    kinds[1:0] = SK_HDR;
    payload[128*(1-1)+:128] = header(1, 4, 0);
    kinds[3:2] = SK_DATA;
    kinds[5:4] = SK_HDR;
    payload[128*(3-1)+:128] = header(3, 0, 0);
    send_raw_data(kinds, payload);

    // Strobe slot where data is due, and data where a strobe is due
    kinds = '0;
    payload = rand_payload();
    kinds[1:0] = SK_HDR;
    payload[128*(1-1)+:128] = header(4, 2, 0);
    kinds[3:2] = SK_STRB;
    kinds[5:4] = SK_HDR;
    payload[128*(3-1)+:128] = header(5, 2, 1);
    kinds[7:6] = SK_DATA;
    kinds[9:8] = SK_DATA;
    send_raw_data(kinds, payload);

    // Message cut by a header in the next flit
    kinds = '0;
    payload = rand_payload();
    kinds[27:26] = SK_HDR;
    payload[128*(14-1)+:128] = header(6, 16, 0);
    kinds[29:28] = SK_DATA;
    send_raw_data(kinds, payload);
    kinds = '0;
    kinds[1:0] = SK_DATA;
    kinds[3:2] = SK_HDR;
    payload = rand_payload();
    payload[128*(2-1)+:128] = header(7, 0, 0);
    send_raw_data(kinds, payload);
    wait_drain();
    // The stray data slot follows the bad header with no header between, so
    // it belongs to the same malformed message
    check(n_malformed == mal_before + 4, $sformatf(
          "%0d malformed messages counted, expected 4", n_malformed - mal_before));

    // Random kinds and headers, judged by the model alone
    repeat (60) begin
      kinds   = 30'({$urandom(), $urandom()});
      payload = rand_payload();
      for (int s = 0; s < 15; s++) begin
        if (kinds[2*s+:2] == SK_HDR && $urandom_range(3, 0) != 0) begin
          payload[128*s+6+:5] = 5'($urandom_range(6, 0));
        end
      end
      send_raw_data(kinds, payload);
    end
    wait_drain();

    // A good message resynchronizes the stream
    kinds = '0;
    payload = rand_payload();
    kinds[1:0] = SK_HDR;
    payload[128*(1-1)+:128] = header(0, 1, 0);
    kinds[3:2] = SK_DATA;
    send_raw_data(kinds, payload);
    wait_drain();
  endtask

  // Peer B and local side A, channel latency L = 200. B sends init flits
  // until both sides are up at 400, and A is reset from 500 to 510 while B's
  // init-ack and link-up flits from before are still in flight. The timeline
  // below is what reaches A's receiver, in A's cycles after its own reset.
  task automatic test_stale_session();
    int t0;
    int t;
    logic [2047:0] f;
    bit up_early;
    bit open_early;
    bit ru_stale;
    bit b_up;
    logic [9:0] b_seq;
    $display("tb_rx: reset of one side with the old session in flight, L = 200");
    stream_on = 0;
    gap_pct   = 0;
    do_reset(3);
    cfg_init_quiet = 16'd50;
    t0 = cycle;
    up_early = 0;
    open_early = 0;
    ru_stale = 0;
    b_up = 0;
    b_seq = '0;
    forever begin
      t = cycle - t0;
      if (t >= 2200) break;
      if (t == 450) check(lc_up, "side A is up before its reset");
      // Reset A at 500, release at 510, with the reset quiet period
      if (t == 500) begin
        req_reset = 1'b1;
        beat_sof_q.delete();
        beat_data_q.delete();
      end
      if (t == 510) begin
        req_reset = 1'b0;
        cfg_init_quiet = 16'd1024;
      end
      if (t >= 510 && t < 1930) begin
        if (lc_up) up_early = 1;
        if (lc_rx_open && t < 1534) open_early = 1;
        if (ru_valid) ru_stale = 1;
      end
      if (beat_sof_q.size() == 0 && (t < 500 || t >= 510)) begin
        if (t < 200) f = make_ctrl(FT_INIT, 1'b0, 1'b0);
        else if (t < 600) f = make_ctrl(FT_INIT, 1'b0, 1'b1);
        else if (t < 910) begin
          // B's old session: data and idle flits with link-up
          if (t[2]) f = make_ctrl(FT_IDLE, 1'b1, 1'b0);
          else begin
            st_kinds[b_seq] = '0;
            st_payload[b_seq] = rand_payload();
            tx_linkup = 1'b1;
            f = data_flit(b_seq);
            b_seq++;
          end
        end else if (t < 1935) f = make_ctrl(FT_INIT, 1'b0, 1'b0);
        else f = make_ctrl(FT_IDLE, 1'b1, 1'b0);
        push_flit(f);
      end
      @(posedge clk);
    end
    check(!up_early, "reset side does not join the old session");
    check(!open_early, "reset side ignores flits in its quiet period");
    check(!ru_stale, "no data flit of the old session is forwarded");
    check(lc_up, "link comes up with the new session");
    gap_pct = 20;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_rx: seed %0d", seed);
    cycle = 0;
    checks = 0;
    errors = 0;
    gap_pct = 20;
    nak_delay = 0;
    nak_count = 0;
    stream_on = 0;
    stream_checked = 0;
    req_reset = 1'b1;
    req_fail = 1'b0;
    req_restart = 1'b0;
    rewind_req = 1'b0;
    tx_linkup = 1'b1;
    tx_next = '0;
    tx_high = '0;
    stall_ack = '0;
    stall_count = 0;
    payload_slots = 15;
    rst_n = 1'b0;
    rp_link_fail = 1'b0;
    cfg_restart = 1'b0;
    cm_nak_sent = 1'b0;
    pcs_rx_valid = 1'b0;
    pcs_rx_sof = 1'b0;
    pcs_rx_data = '0;
    cfg_init_quiet = 16'd1024;
    model_reset();
    for (int i = 0; i < 1024; i++) begin
      st_kinds[i]   = '0;
      st_payload[i] = rand_payload();
    end

    check(crc_self_test(), "reference CRC fails its check value");

    test_bring_up();
    sync_sender();
    test_link_events();
    test_alignment();
    test_sequence();
    test_credit_flits();
    test_random_traffic(1500);
    test_reinit_after_traffic(0);
    test_random_traffic(300);
    test_reinit_after_traffic(1);
    test_reset_mid_flit(3);
    test_reset_mid_flit(4);
    stream_on = 1;
    test_random_traffic(500);
    test_malformed();
    test_stale_session();

    wait_cycles(10);
    $display("tb_rx: %0d cycles, %0d slots checked in stream order, %0d NAKs answered", cycle,
             stream_checked, nak_count);
    $display("tb_rx: events: %0d CRC, %0d sequence, %0d malformed, %0d peer reset, %0d flush",
             n_ev_crc, n_ev_seq, n_malformed, n_peer_reset, n_flush);
    $display("tb_rx: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1);
    $finish;
  end

endmodule
