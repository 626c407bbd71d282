// Receive buffer banks

module tbl_rxbuf_bank #(
    parameter integer NCONS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire up_valid,
    input wire [7:0] up_slot_valid,
    input wire [4:0] bk_abort_slots,
    input wire bk_wq_valid,
    input wire [1023:0] bk_wq_row,
    input wire [NCONS-1:0] bk_want_ram,
    input wire [NCONS*3-1:0] bk_req_vc,
    input wire [NCONS*2-1:0] bk_req_bank,
    input wire [NCONS*8-1:0] bk_req_row,
    input wire [3:0] bk_bank_wanted,
    output wire bk_must_write,
    output wire [NCONS-1:0] bk_grant,
    output wire [3:0] bk_rd_en,
    output wire [31:0] bk_rd_row,
    output wire [11:0] bk_rd_vc,
    output wire bk_wr_en,
    output wire [3:0] bk_wr_bank_oh,
    output wire [9:0] bk_wr_id,
    output wire bk_wr_steal,
    output wire [6:0] bk_unwritten,
    output wire [4095:0] bk_bank_rdata,
    output wire [35:0] bk_free_count
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NB = TBL_RB_BANKS;
  localparam integer RW = TBL_BEAT_W;
  localparam integer AW = TBL_RB_ROW_W;
  localparam integer BANK_AW = AW - 2;
  localparam integer GW = (NCONS > 1) ? $clog2(NCONS) : 1;

  integer b;
  integer i;

  wire [NB-1:0] bk_has_free;
  wire [NB*BANK_AW-1:0] bk_alloc_row;

  // Give the first bank of the late range, or else of the whole mask
  function automatic [1:0] bk_first_bank(input [3:0] mask, input [3:0] late);
    integer n;
    begin
      bk_first_bank = 2'd0;
      for (n = 3; n >= 0; n = n - 1) begin
        if (late != 4'd0) begin
          if (late[n]) bk_first_bank = n[1:0];
        end else if (mask[n]) begin
          bk_first_bank = n[1:0];
        end
      end
    end
  endfunction

  // Decide whether the queued row must be written this cycle. With Q rows
  // queued and S slots in the tail rows, one beat adds at most one row to
  // Q + S / 8. Writing whenever 8Q + S >= 64 therefore keeps Q at 8 or
  // less. Below that the row waits for a bank that no consumer reads.
  // 8Q + S counts the slots not yet written to a bank, since a completed row
  // moves its 8 slots from S to 8Q, so it is kept in one register. An
  // aborted message takes its slots out of Q and S together.
  reg [6:0] bk_unwritten_q;
  reg [3:0] bk_beat_slots;
  reg [1:0] bk_force_bank;
  reg bk_force_found;
  reg bk_must_write_r;

  // Mark the banks from the one after the bank written last onwards, so a first free bank
  // in that order is a priority pick over two ranges rather than a rotation
  reg [NB-1:0] bk_wr_from_q;
  wire [NB-1:0] bk_free_late = bk_has_free & bk_wr_from_q;

  always @* begin
    bk_beat_slots = 4'd0;
    for (i = 0; i < TBL_BEAT_SLOTS; i = i + 1)
    bk_beat_slots = bk_beat_slots + {3'd0, up_valid && up_slot_valid[i]};
    bk_force_bank   = bk_first_bank(bk_has_free, bk_free_late);
    bk_force_found  = |bk_has_free;
    bk_must_write_r = bk_wq_valid && bk_force_found && (bk_unwritten_q >= 7'd64);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bk_unwritten_q <= 7'd0;
    else if (lc_flush) bk_unwritten_q <= 7'd0;
    else
      bk_unwritten_q <= bk_unwritten_q + {3'd0, bk_beat_slots} - {3'd0, bk_wr_en, 3'd0} -
          {2'd0, bk_abort_slots};
  end

  // Grant each bank to one reader, round robin. A forced row write takes
  // its bank first and that bank's reader waits a cycle. Each bank keeps
  // the groups after its last grant as a mask, so the pick is the first
  // request above the mask's start, or else the first request at all, and
  // no request vector is rotated.
  reg [NCONS-1:0] bk_after_q[0:NB-1];
  reg [NCONS-1:0] bk_grant_r;
  reg [NB-1:0] bk_rd_en_r;
  reg [GW-1:0] bk_rd_grp[0:NB-1];
  reg [NB*3-1:0] bk_rd_vc_r;
  reg [NB*BANK_AW-1:0] bk_rd_row_r;
  reg [NCONS-1:0] bk_bank_req[0:NB-1];
  reg [NCONS-1:0] bk_bank_late[0:NB-1];
  reg [NCONS-1:0] bk_bank_pick[0:NB-1];
  reg [NCONS-1:0] bk_after_n[0:NB-1];
  reg bk_found;

  always @* begin
    bk_grant_r = {NCONS{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      for (i = 0; i < NCONS; i = i + 1)
      bk_bank_req[b][i] = bk_want_ram[i] && (bk_req_bank[2*i+:2] == b[1:0]) &&
          !(bk_must_write && bk_force_bank == b[1:0]);
      bk_bank_late[b] = bk_bank_req[b] & bk_after_q[b];

      // Pick the first request of the late range, or else of all
      bk_bank_pick[b] = {NCONS{1'b0}};
      bk_found = 1'b0;
      for (i = 0; i < NCONS; i = i + 1) begin
        if (!bk_found && (bk_bank_late[b] != {NCONS{1'b0}} ? bk_bank_late[b][i] :
                          bk_bank_req[b][i])) begin
          bk_bank_pick[b][i] = 1'b1;
          bk_found = 1'b1;
        end
      end

      // Mark the groups after the pick for the next round
      bk_after_n[b][0] = 1'b0;
      for (i = 1; i < NCONS; i = i + 1)
      bk_after_n[b][i] = bk_after_n[b][i-1] | bk_bank_pick[b][i-1];

      bk_rd_en_r[b] = bk_bank_req[b] != {NCONS{1'b0}};
      bk_rd_grp[b]  = {GW{1'b0}};
      for (i = 0; i < NCONS; i = i + 1) if (bk_bank_pick[b][i]) bk_rd_grp[b] = i[GW-1:0];
      bk_rd_vc_r[3*b+:3] = bk_req_vc[3*bk_rd_grp[b]+:3];
      bk_rd_row_r[BANK_AW*b+:BANK_AW] = bk_req_row[BANK_AW*bk_rd_grp[b]+:BANK_AW];
      bk_grant_r = bk_grant_r | bk_bank_pick[b];
    end
  end

  assign bk_grant  = bk_grant_r;
  assign bk_rd_en  = bk_rd_en_r;
  assign bk_rd_row = bk_rd_row_r;
  assign bk_rd_vc  = bk_rd_vc_r;

  // Write the queued row to the forced bank, or else to the first idle bank
  // with a free row after the last bank written. A bank is read exactly when
  // it is wanted and not forced, so the pick does not wait for the grants.
  // The pick and its row are worked out from registers for each set of
  // wanted banks, and the wanted banks only select one of them.
  reg [1:0] bk_wr_bank;
  reg bk_wr_found;
  reg [1:0] bk_pick_bank[0:(1<<NB)-1];
  reg [(1<<NB)-1:0] bk_pick_found;
  reg [NB-1:0] bk_pick_wanted;
  reg [NB-1:0] bk_wr_bank_oh_r;

  assign bk_wr_steal = bk_must_write && bk_bank_wanted[bk_force_bank];

  always @* begin
    for (i = 0; i < (1 << NB); i = i + 1) begin
      bk_pick_wanted = i[NB-1:0];
      bk_pick_bank[i] =
          bk_first_bank(bk_has_free & ~bk_pick_wanted, bk_free_late & ~bk_pick_wanted);
      bk_pick_found[i] = |(bk_has_free & ~bk_pick_wanted);
    end
    bk_wr_bank = bk_must_write ? bk_force_bank : bk_pick_bank[bk_bank_wanted];
    bk_wr_found = bk_must_write || bk_pick_found[bk_bank_wanted];
    bk_wr_bank_oh_r = {NB{1'b0}};
    if (bk_wq_valid && bk_wr_found) bk_wr_bank_oh_r[bk_wr_bank] = 1'b1;
  end

  assign bk_must_write = bk_must_write_r;
  assign bk_wr_bank_oh = bk_wr_bank_oh_r;
  assign bk_wr_en = bk_wq_valid && bk_wr_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_wr_from_q <= {NB{1'b1}};
      for (b = 0; b < NB; b = b + 1) bk_after_q[b] <= {{(NCONS - 1) {1'b1}}, 1'b0};
    end else begin
      if (bk_wr_en) begin
        for (b = 0; b < NB; b = b + 1)
        bk_wr_from_q[b] <= (bk_wr_bank == 2'd3) || (b[1:0] > bk_wr_bank);
      end
      for (b = 0; b < NB; b = b + 1) begin
        if (bk_rd_en_r[b]) bk_after_q[b] <= bk_after_n[b];
      end
    end
  end

  // Free list and RAM of each bank

  // Register the bank accesses. Each bank then runs its read or write a cycle after the
  // grant, from flops, and the read row goes to the consumers straight from the bank.
  // Reads and writes of a bank keep their order, so a row freed by a read and written
  // again in the next cycle is still read first.
  reg [NB-1:0] bk_ram_ce_s1;
  reg [NB-1:0] bk_ram_we_s1;
  reg [BANK_AW-1:0] bk_ram_addr_s1[0:NB-1];
  reg [RW-1:0] bk_ram_wdata_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_ram_ce_s1 <= {NB{1'b0}};
      bk_ram_we_s1 <= {NB{1'b0}};
    end else begin
      bk_ram_ce_s1 <= bk_rd_en | bk_wr_bank_oh;
      bk_ram_we_s1 <= bk_wr_bank_oh;
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < NB; b = b + 1) begin
      if (bk_rd_en[b] || bk_wr_bank_oh[b])
        bk_ram_addr_s1[b] <= bk_wr_bank_oh[b] ? bk_alloc_row[BANK_AW*b+:BANK_AW] : bk_rd_row_r[BANK_AW*b+:BANK_AW];
    end
    // Load the queue head whenever there is one, so the late write decision
    // does not drive the enables of the whole row
    if (bk_wq_valid) bk_ram_wdata_s1 <= bk_wq_row;
  end

  genvar gb;
  generate
    for (gb = 0; gb < NB; gb = gb + 1) begin : g_bank
      tbl_rxbuf_free u_free (
          .clk           (clk),
          .rst_n         (rst_n),
          .lc_flush      (lc_flush),
          .fl_alloc      (bk_wr_bank_oh[gb]),
          .fl_has_free   (bk_has_free[gb]),
          .fl_alloc_row  (bk_alloc_row[BANK_AW*gb+:BANK_AW]),
          .fl_release    (bk_rd_en[gb]),
          .fl_release_row(bk_rd_row[BANK_AW*gb+:BANK_AW]),
          .fl_count      (bk_free_count[9*gb+:9])
      );

      tbl_ram_sp #(
          .DEPTH(TBL_RB_BANK_ROWS),
          .WIDTH(RW),
          .AW   (BANK_AW)
      ) u_ram (
          .clk  (clk),
          .ce   (bk_ram_ce_s1[gb]),
          .we   (bk_ram_we_s1[gb]),
          .addr (bk_ram_addr_s1[gb]),
          .wdata(bk_ram_wdata_s1),
          .rdata(bk_bank_rdata[RW*gb+:RW])
      );
    end
  endgenerate

  reg [AW-1:0] bk_pick_id[0:(1<<NB)-1];

  always @* begin
    for (i = 0; i < (1 << NB); i = i + 1)
    bk_pick_id[i] = {bk_pick_bank[i], bk_alloc_row[BANK_AW*bk_pick_bank[i]+:BANK_AW]};
  end

  wire [AW-1:0] bk_force_id = {bk_force_bank, bk_alloc_row[BANK_AW*bk_force_bank+:BANK_AW]};
  assign bk_wr_id = bk_must_write ? bk_force_id : bk_pick_id[bk_bank_wanted];
  assign bk_unwritten = bk_unwritten_q;

endmodule
