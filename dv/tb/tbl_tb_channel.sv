// PCS and channel model

module tbl_tb_channel #(
    parameter int DIR = 0,
    parameter bit WEIGHT_FIELD = 1'b0
) (
    input  logic          clk,
    input  logic          tx_rst_n,
    input  logic          tx_valid,
    output logic          tx_ready,
    input  logic          tx_sof,
    input  logic [1023:0] tx_data,
    output logic          rx_valid,
    output logic          rx_sof,
    output logic [1023:0] rx_data
);

  import tbl_tb_ref::*;

  localparam int DEPTH = 512;

  logic   [  1025:0] ring                      [DEPTH];
  longint            stamp                     [DEPTH];
  bit                ring_valid                [DEPTH];
  int                wr_ptr = 0;
  bit     [    63:0] rng;

  // Flit assembly and fault state
  bit                have_beat0 = 1'b0;
  bit     [  1023:0] beat0;
  bit                corrupt_flit = 1'b0;
  bit                corrupt_beat;
  int                corrupt_bit;
  int                drop_left = 0;
  bit     [  2047:0] forge_delta;
  bit                credit_seen = 1'b0;

  // Flit rewrite state
  bit                hook_have_beat0 = 1'b0;
  int                hook_ptr0;
  bit     [  1023:0] hook_beat0;
  int                malform_left = 0;

  // Sender state seen at the transmit side
  bit     [2047:128] sent_payload              [ 1024];
  bit     [    29:0] sent_kinds                [ 1024];
  bit     [     9:0] next_new_seq = 10'd0;
  bit                in_replay = 1'b0;
  int                flits_since_replay = 1000;
  longint            sent_total                [   16];

  initial begin
    rng = rng_seed(300 + DIR);
    for (int i = 0; i < 16; i++) sent_total[i] = 0;
    for (int i = 0; i < DEPTH; i++) begin
      ring_valid[i] = 1'b0;
      ring[i] = '0;
      stamp[i] = 0;
    end
  end

  assign tx_ready = 1'b1;

  function automatic int pick(int span);
    return (span <= 1) ? 0 : int'(rng_next(rng) % 64'(span));
  endfunction

  function automatic void format_error(string msg);
    cstat[DIR].format_errors++;
    fail($sformatf("channel %0d: %s", DIR, msg));
  endfunction

  // Count the slots of each message header in a new data flit
  function automatic void count_credits(bit [2047:0] flit);
    bit [127:0] header;
    int pair, total, nstrb;
    for (int s = 1; s < 16; s++) begin
      if (flit[64+2*(s-1)+:2] != 2'd1) continue;
      header = flit[128*s+:128];
      nstrb  = header[11] ? ((header[10:6] > 5'd8) ? 2 : 1) : 0;
      total  = 1 + nstrb + int'(header[10:6]);
      pair   = 2 * int'(header[4:2]) + int'(header[5]);
      if ((sent_total[pair] % 8192) + longint'(total) >= 8192) begin
        cstat[DIR].credit_wraps++;
        if (ccfg[DIR].wrap_drops > 0) begin
          ccfg[DIR].wrap_drops--;
          ccfg[DIR].drop_now = 1'b1;
          cstat[DIR].wrap_bursts++;
        end
      end
      sent_total[pair] += longint'(total);
      credit_sent[DIR][pair] = 13'(sent_total[pair]);
    end
  endfunction

  // Check a sync flit against the slots this side's peer has sent
  function automatic void check_sync(bit [2047:0] flit);
    bit [12:0] freed, held;
    int shared;
    if (cycle < credit_check_after) return;
    shared = 0;
    for (int i = 0; i < 16; i++) begin
      freed = (i < 8) ? flit[128+16*i+:13] : flit[256+16*(i-8)+:13];
      held  = credit_sent[1-DIR][i] - freed;
      if (i % 2 == 0 && held > 13'd64)
        format_error($sformatf(
                     "sync reports %0d slots freed on VC %0d reserved pool, %0d sent: %0d held over 64",
                     freed,
                     i / 2,
                     credit_sent[1-DIR][i],
                     held
                     ));
      if (i % 2 == 1) shared += int'(held);
    end
    if (shared > 7552)
      format_error($sformatf("sync leaves %0d shared slots held, over the pool of 7,552", shared));
    cstat[DIR].syncs_checked++;
  endfunction

  // Follow new and replayed data flits and the advertised buffer sizes
  function automatic void track_sender(bit [2047:0] flit);
    bit [2:0] kind_type;
    bit [9:0] seq, distance;
    kind_type = flit[2:0];
    seq = flit[17:8];

    // Restart the session state on every init flit
    if (kind_type == 3'd4) begin
      next_new_seq = 10'd0;
      in_replay = 1'b0;
      for (int i = 0; i < 16; i++) begin
        sent_total[i] = 0;
        credit_sent[DIR][i] = 13'd0;
      end
      for (int v = 0; v < 8; v++)
      if (flit[128+16*v+:16] != 16'd64)
        format_error($sformatf(
                     "init flit advertises %0d reserved slots for VC %0d", flit[128+16*v+:16], v));
      if (flit[256+:16] != 16'd7552)
        format_error($sformatf("init flit advertises %0d shared slots", flit[256+:16]));
      return;
    end

    if (kind_type == 3'd3) begin
      for (int i = 0; i < 16; i++)
      sync_freed[DIR][i] = (i < 8) ? flit[128+16*i+:13] : flit[256+16*(i-8)+:13];
      cstat[DIR].syncs_seen++;
      check_sync(flit);
    end

    // Count credit flits sent during a replay or right after it
    if (kind_type == 3'd2 && (in_replay || flits_since_replay < 4)) cstat[DIR].credit_near_replay++;

    if (kind_type != 3'd1) begin
      if (in_replay) begin
        in_replay = 1'b0;
        flits_since_replay = 0;
      end
      flits_since_replay++;
      return;
    end

    if (seq == next_new_seq) begin
      sent_payload[seq] = flit[2047:128];
      sent_kinds[seq]   = flit[93:64];
      if (seq == 10'd1023) cstat[DIR].seq_wraps++;
      if (seq == 10'd1021 && ccfg[DIR].wrap_drops > 0) begin
        ccfg[DIR].wrap_drops--;
        ccfg[DIR].drop_now = 1'b1;
        cstat[DIR].wrap_bursts++;
      end
      next_new_seq = seq + 10'd1;
      count_credits(flit);
      if (in_replay) begin
        in_replay = 1'b0;
        flits_since_replay = 0;
      end
      flits_since_replay++;
      if (ccfg[DIR].measure) begin
        for (int s = 1; s < 16; s++) if (flit[64+2*(s-1)+:2] != 2'd0) cstat[DIR].new_slots++;
      end
      return;
    end

    // Check a replayed flit against the flit first sent with its number
    distance = next_new_seq - seq;
    if (distance > 10'd512) begin
      format_error($sformatf("data flit %0d sent with %0d as the next new number", seq, next_new_seq
                   ));
      return;
    end
    if (sent_payload[seq] != flit[2047:128] || sent_kinds[seq] != flit[93:64])
      format_error($sformatf("replayed flit %0d differs from the flit first sent", seq));
    if (!in_replay) cstat[DIR].replays++;
    in_replay = 1'b1;
    cstat[DIR].replayed_flits++;
  endfunction

  // Print the first wrong weight fields; the test fails on their count when it ends
  function automatic void weight_error(string msg);
    cstat[DIR].weight_errors++;
    if (cstat[DIR].weight_errors <= 4)
      $display("WEIGHT [cycle %0d] channel %0d: %s", cycle, DIR, msg);
  endfunction

  // Check the port weight field of every header in a data flit
  function automatic void check_weights(bit [2047:0] flit);
    bit [127:0] header;
    bit [7:0] weight;
    bit known;
    int port;
    for (int s = 1; s < 16; s++) begin
      if (flit[64+2*(s-1)+:2] != 2'd1) continue;
      header = flit[128*s+:128];
      weight = header[103:96];
      port   = int'(header[13:12]);
      if (header[127:104] != 0)
        weight_error($sformatf("header of opcode %0d sets bits [127:104]", header[1:0]));
      if (header[1:0] != 2'd0) begin
        if (weight != 0)
          weight_error($sformatf("header of opcode %0d carries weight %0d", header[1:0], weight));
        continue;
      end
      cstat[DIR].weights_checked++;
      known = weight_seen(weight, DIR, port);
      if (!known)
        weight_error($sformatf(
                     "read request of port %0d tag %0d carries weight %0d, PORT_WEIGHT %h (before %h)",
                     port,
                     header[21:14],
                     weight,
                     port_weight[DIR],
                     port_weight_before[DIR]
                     ));
    end
  endfunction

  // Check slot 0 of a sent flit and count its slots
  function automatic void decode(bit [2047:0] flit);
    bit [127:0] slot0, header;
    bit [ 2:0] kind_type;
    bit [29:0] kinds;
    int used, writes, s, nstrb;
    slot0 = flit[127:0];
    kind_type = slot0[2:0];
    kinds = slot0[93:64];
    cstat[DIR].all_flits++;
    if (kind_type == 3'd1) cstat[DIR].all_data_flits++;
    flit_cover[DIR].flit_type[kind_type]++;
    if (kind_type == 3'd1) begin
      for (s = 1; s < 16; s++) begin
        header = flit[128*s+:128];
        if (kinds[2*(s-1)+:2] == 2'd1) begin
          flit_cover[DIR].opcode[header[1:0]]++;
          nstrb = header[11] ? ((header[10:6] > 5'd8) ? 2 : 1) : 0;
          if (nstrb == 1) flit_cover[DIR].strobe1++;
          if (nstrb == 2) flit_cover[DIR].strobe2++;
          if (s + nstrb + int'(header[10:6]) > 15) flit_cover[DIR].continued++;
        end
      end
    end
    if (!ccfg[DIR].check_format) return;

    if (kind_type > 3'd4) format_error($sformatf("flit type %0d", kind_type));
    if (slot0[127:96] != flit_crc(flit))
      format_error(
          $sformatf(
          "type %0d flit sent with CRC %h, expected %h", kind_type, slot0[127:96], flit_crc(flit)));
    if (slot0[7:6] != 0 || slot0[31:28] != 0 || slot0[63:58] != 0 || slot0[95:94] != 0)
      format_error($sformatf("type %0d flit sets reserved slot 0 bits", kind_type));
    if (kind_type != 3'd1 && (slot0[17:8] != 0 || kinds != 0))
      format_error($sformatf("type %0d flit carries a sequence number or slot kinds", kind_type));
    if ((kind_type == 3'd3 || kind_type == 3'd4) && (slot0[44:32] != 0 || slot0[57:45] != 0 ||
                                                     slot0[27:18] != 0 || slot0[5] != 0))
      format_error($sformatf("type %0d flit carries credit fields, an ack or a NAK", kind_type));
    if (kind_type == 3'd2 && (slot0[32] || slot0[45]))
      format_error("credit flit with slot 0 credit fields set");
    if (kind_type != 3'd4 && slot0[4]) format_error("init-ack bit outside an init flit");
    if (WEIGHT_FIELD && kind_type == 3'd1) check_weights(flit);
    track_sender(flit);

    if (!ccfg[DIR].measure) return;
    cstat[DIR].flits++;
    case (kind_type)
      3'd0: cstat[DIR].idle_flits++;
      3'd2: cstat[DIR].credit_flits++;
      3'd3: cstat[DIR].sync_flits++;
      3'd4: cstat[DIR].init_flits++;
      default: ;
    endcase
    if (kind_type != 3'd1) return;
    cstat[DIR].data_flits++;
    used   = 0;
    writes = 0;
    for (s = 1; s < 16; s++) if (kinds[2*(s-1)+:2] != 2'd0) used++;
    for (s = 1; s + 4 < 16; s++) begin
      header = flit[128*s+:128];
      if (kinds[2*(s-1)+:2] == 2'd1 && header[1:0] == 2'd1 && header[10:6] == 5'd4 &&
          !header[11] && kinds[2*s+:8] == 8'b10_10_10_10)
        writes++;
    end
    cstat[DIR].msg_slots += longint'(used);
    cstat[DIR].whole_writes += longint'(writes);
    if (writes == 3) cstat[DIR].three_write_flits++;
  endfunction

  function automatic bit rewrite_wanted();
    return ccfg[DIR].resize_init || ccfg[DIR].swap_pool_vcs != 0 || ccfg[DIR].malform_armed ||
        malform_left > 0;
  endfunction

  // Swap the two counts of a (VC, pool) pair in a credit or sync flit
  function automatic void swap_pair_fields(inout bit [2047:0] flit, input int low, input int high,
                                           input int width);
    bit [12:0] reserved, shared;
    for (int b = 0; b < width; b++) begin
      reserved[b] = flit[low+b];
      shared[b]   = flit[high+b];
    end
    for (int b = 0; b < width; b++) begin
      flit[low+b]  = shared[b];
      flit[high+b] = reserved[b];
    end
  endfunction

  // Apply the test's rewrites to one flit and say whether it changed
  function automatic bit [2047:0] rewrite(bit [2047:0] flit, output bit changed);
    bit [2047:0] original;
    bit [127:0] header;
    bit [2:0] kind_type;
    bit [12:0] field;
    original  = flit;
    kind_type = flit[2:0];

    // Advertise other buffer sizes in init flits
    if (kind_type == 3'd4 && ccfg[DIR].resize_init) begin
      for (int v = 0; v < 8; v++) flit[128+16*v+:16] = 16'(ccfg[DIR].init_reserved[v]);
      flit[256+:16] = 16'(ccfg[DIR].init_shared);
    end

    // Swap the pools of the chosen VCs in headers and in every credit field
    if (ccfg[DIR].swap_pool_vcs != 0) begin
      if (kind_type == 3'd1)
        for (int s = 1; s < 16; s++)
        if (flit[64+2*(s-1)+:2] == 2'd1 && ccfg[DIR].swap_pool_vcs[flit[128*s+2+:3]])
          flit[128*s+5] = ~flit[128*s+5];
      if (kind_type == 3'd0 || kind_type == 3'd1)
        for (int f = 0; f < 2; f++) begin
          field = flit[32+13*f+:13];
          if (field[0] && ccfg[DIR].swap_pool_vcs[field[3:1]]) flit[32+13*f+4] = ~field[4];
        end
      for (int v = 0; v < 8; v++) begin
        if (!ccfg[DIR].swap_pool_vcs[v]) continue;
        if (kind_type == 3'd2) swap_pair_fields(flit, 128 + 16 * v, 128 + 16 * v + 8, 8);
        if (kind_type == 3'd3 && v < 4) swap_pair_fields(flit, 128 + 32 * v, 128 + 32 * v + 16, 13);
        if (kind_type == 3'd3 && v >= 4)
          swap_pair_fields(flit, 256 + 32 * (v - 4), 256 + 32 * (v - 4) + 16, 13);
      end
    end

    // Make one marked message malformed: its header, then the kind of one later slot
    if (kind_type == 3'd1 && (ccfg[DIR].malform_armed || malform_left > 0)) begin
      for (int s = 1; s < 16; s++) begin
        if (flit[64+2*(s-1)+:2] == 2'd0) continue;
        if (malform_left > 0) begin
          malform_left--;
          if (malform_left == 0) flit[64+2*(s-1)+:2] = 2'd3;
          continue;
        end
        header = flit[128*s+:128];
        if (ccfg[DIR].malform_armed && flit[64+2*(s-1)+:2] == 2'd1 &&
            header[4:2] == ccfg[DIR].malform_vc && header[23:14] == ccfg[DIR].malform_tag) begin
          flit[128*s+6+:5] = ccfg[DIR].malform_data;
          flit[128*s+11] = ccfg[DIR].malform_partial;
          ccfg[DIR].malform_armed = 1'b0;
          malform_left = ccfg[DIR].malform_strobe_at;
          cstat[DIR].malformed++;
        end
      end
    end

    changed = flit != original;
    return flit;
  endfunction

  // Monitor the sent beats
  always @(posedge clk) begin
    // Drop a half-sent flit when the sender is reset between its beats
    if (tx_rst_n !== 1'b1 && have_beat0) begin
      have_beat0 = 1'b0;
      cstat[DIR].cut_flits++;
    end

    if (tx_valid && tx_ready) begin
      if (tx_sof) begin
        if (have_beat0) format_error("start of flit before beat 1 of the previous flit");
        have_beat0 = 1'b1;
        beat0 = tx_data;
      end else if (!have_beat0) begin
        format_error("beat without start of flit and no beat 0 before it");
      end else begin
        have_beat0 = 1'b0;
        decode({tx_data, beat0});
      end
    end
  end

  // Delay line with optional corruption and drops
  always @(posedge clk) begin
    logic [1023:0] data;
    bit keep;
    data = tx_data;
    keep = tx_valid && tx_ready;
    if (keep && tx_sof) begin
      corrupt_flit = (ccfg[DIR].corrupt_one_in > 0) && (pick(ccfg[DIR].corrupt_one_in) == 0);
      corrupt_beat = pick(2) == 1;
      corrupt_bit  = pick(1024);
      if (ccfg[DIR].drop_all) drop_left = 0;
      else if (drop_left > 0) drop_left--;
      else if (ccfg[DIR].drop_now || (ccfg[DIR].drop_one_in > 0 && pick(
              ccfg[DIR].drop_one_in
          ) == 0)) begin
        drop_left = ccfg[DIR].drop_burst - 1;
        ccfg[DIR].drop_now = 1'b0;
      end else if (credit_seen && ccfg[DIR].drop_after_credit > 0 && tx_data[2:0] == 3'd1) begin
        drop_left   = 0;
        credit_seen = 1'b0;
        ccfg[DIR].drop_after_credit--;
        cstat[DIR].credit_drops++;
      end else drop_left = -1;

      // Drop the first data flit after a standalone credit flit on demand
      if (tx_data[2:0] == 3'd2) credit_seen = ccfg[DIR].drop_after_credit > 0;

      // Corrupt only the chosen flit types, every one of them during a forced run, and the next
      // one of each type marked in corrupt_next_of
      if (!ccfg[DIR].corrupt_types[tx_data[2:0]]) corrupt_flit = 1'b0;
      else if (ccfg[DIR].corrupt_run > 0 && drop_left < 0) begin
        corrupt_flit = 1'b1;
        ccfg[DIR].corrupt_run--;
      end else if (ccfg[DIR].corrupt_next_of[tx_data[2:0]] && drop_left < 0) begin
        corrupt_flit = 1'b1;
        ccfg[DIR].corrupt_next_of[tx_data[2:0]] = 1'b0;
      end
      // Drop the init flits with init-ack clear on demand
      if (ccfg[DIR].drop_init_open && tx_data[2:0] == 3'd4 && !tx_data[4] && drop_left < 0) begin
        drop_left = 0;
        corrupt_flit = 1'b0;
        cstat[DIR].init_open_dropped++;
      end

      // Count the longest run of consecutive sync flits lost
      if (tx_data[2:0] == 3'd3) begin
        if (drop_left >= 0 || corrupt_flit) cstat[DIR].sync_run++;
        else cstat[DIR].sync_run = 0;
        if (cstat[DIR].sync_run > cstat[DIR].sync_run_max)
          cstat[DIR].sync_run_max = cstat[DIR].sync_run;
      end

      // Move the first value of a sync flit past the accept window, with a good CRC
      if (tx_data[2:0] == 3'd3 && ccfg[DIR].forge_sync > 0 && drop_left < 0 && !corrupt_flit) begin
        forge_delta = '0;
        forge_delta[128+:13] = data[128+:13] ^ (data[128+:13] + 13'd2000);
        data[128+:13] = data[128+:13] + 13'd2000;
        data[96+:32] = data[96+:32] ^ flit_crc(forge_delta) ^ flit_crc('0);
        ccfg[DIR].forge_sync--;
        cstat[DIR].forged++;
      end

      if (drop_left >= 0) begin
        cstat[DIR].dropped++;
        if (tx_data[2:0] == 3'd1) cstat[DIR].lost_data++;
      end else if (corrupt_flit) begin
        cstat[DIR].corrupted++;
        cstat[DIR].corrupted_type[tx_data[2:0]]++;
        if (tx_data[2:0] == 3'd1) cstat[DIR].lost_data++;
      end
    end
    if (keep && drop_left >= 0) keep = 1'b0;
    if (keep && corrupt_flit && drop_left < 0 && corrupt_beat == !tx_sof)
      data[corrupt_bit] = ~data[corrupt_bit];

    // Rewrite a whole flit once its beat 1 is here, with a good CRC, while beat 0 waits
    if (tx_valid && tx_ready && tx_sof) begin
      hook_have_beat0 = keep && !corrupt_flit;
      hook_ptr0 = wr_ptr;
      hook_beat0 = data;
    end else if (tx_valid && tx_ready && hook_have_beat0) begin
      bit [2047:0] flit;
      bit changed;
      hook_have_beat0 = 1'b0;
      if (keep && rewrite_wanted()) begin
        flit = rewrite({data, hook_beat0}, changed);
        if (changed) begin
          if ((wr_ptr + DEPTH - hook_ptr0) % DEPTH >= ccfg[DIR].latency)
            format_error("beat 0 of a rewritten flit already left the channel");
          flit[96+:32] = flit_crc(flit);
          ring[hook_ptr0] <= {1'b1, 1'b0, flit[1023:0]};
          data = flit[2047:1024];
          cstat[DIR].rewritten++;
        end
      end
    end
    ring[wr_ptr] <= {tx_sof, 1'b0, data};
    ring_valid[wr_ptr] <= keep;
    stamp[wr_ptr] <= cycle;
    wr_ptr <= (wr_ptr + 1) % DEPTH;
  end

  // Read the beat sent ccfg[DIR].latency cycles ago
  int rd_ptr;
  always_comb begin
    rd_ptr   = (wr_ptr + DEPTH - ccfg[DIR].latency) % DEPTH;
    rx_valid = ring_valid[rd_ptr];
    rx_sof   = rx_valid && ring[rd_ptr][1025];
    rx_data  = ring[rd_ptr][1023:0];
  end

  // Check the model's own ccfg[DIR].latency
  always @(posedge clk) begin
    if (rx_valid && stamp[rd_ptr] + longint'(ccfg[DIR].latency) != cycle)
      fail($sformatf(
           "channel %0d: beat sent at cycle %0d arrived at cycle %0d, ccfg[DIR].latency %0d",
           DIR,
           stamp[rd_ptr],
           cycle,
           ccfg[DIR].latency
           ));
  end

endmodule
