// Switch stream source

module tbl_tb_sw_source #(
    parameter int INST = 0,
    parameter int VC   = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    output logic          valid,
    input  logic          ready,
    output logic [1023:0] data,
    output logic [   3:0] nslots,
    output logic          sop,
    output logic          eop
);

  import tbl_tb_ref::*;
  import tbl_tb_sw_ref::*;

  bit     [63:0] rng;
  msg_t          current;
  bit            have_msg = 1'b0;
  int            beat = 0;

  // Cycle of the first beat taken since the last reset ended
  longint        first_taken = -1;

  initial begin
    rng = sw_rng_seed(1000 + 16 * INST + VC);
    valid = 1'b0;
    data = '0;
    nslots = '0;
    sop = 1'b0;
    eop = 1'b0;
  end

  // Present one beat of the current message, with junk above its last slot
  task automatic present();
    logic [1023:0] beat_data;
    int base, count;
    base  = BEAT_SLOTS * beat;
    count = current.nslots - base;
    if (count > BEAT_SLOTS) count = BEAT_SLOTS;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      beat_data[128*k+:64] = rng_next(rng);
      beat_data[128*k+64+:64] = rng_next(rng);
      if (k < count) beat_data[128*k+:128] = current.slot[base+k];
    end
    data   <= beat_data;
    nslots <= 4'(count);
    sop    <= beat == 0;
    eop    <= base + count >= current.nslots;
  endtask

  always @(posedge clk) begin
    bit offer;

    // Start the message again after a reset, which loses the beats already taken
    if (rst_n !== 1'b1) begin
      first_taken = -1;
      if (beat != 0) begin
        beat = 0;
        present();
      end
    end else if (valid === 1'b1 && ready === 1'b1) begin
      if (first_taken < 0) first_taken = cycle;
      if (eop) begin
        msg_taken(INST, VC, current);
        have_msg = 1'b0;
        beat = 0;
      end else begin
        beat++;
        present();
      end
    end else if (valid === 1'b1 && measure) begin
      tx_stall[INST][VC]++;
    end

    // Take the next message, a test's own first
    if (!have_msg && force_q[INST][VC].size() > 0) begin
      current = force_q[INST][VC].pop_front();
      current.serial = generated[INST][VC];
      generated[INST][VC]++;
      have_msg = 1'b1;
      beat = 0;
      present();
    end else if (!have_msg && scfg[INST][VC].go && generated[INST][VC] < scfg[INST][VC].target) begin
      current = make_msg(rng, INST, VC, scfg[INST][VC]);
      generated[INST][VC]++;
      have_msg = 1'b1;
      beat = 0;
      present();
    end

    // Hold a beat until it is taken, and insert gaps between beats
    if (!have_msg) offer = 1'b0;
    else if (valid === 1'b1 && !(ready === 1'b1 && rst_n === 1'b1)) offer = 1'b1;
    else offer = rand_range(rng, 0, 99) >= scfg[INST][VC].gap_pct;
    valid <= offer;
  end

endmodule
