// Inbound bridge response list pick and descriptors

module tbl_axi_in_rsp_desc (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire dw_valid,
    input wire dw_pend,
    input wire [1:0] dw_bank,
    input wire [1:0] dw_bank_after,
    input wire [7:0] dw_idx,
    input wire [364:0] dw_data,
    input wire [31:0] ls_ready,
    input wire [31:0] ls_ready2,
    input wire [63:0] ls_bank,
    input wire [3:0] pf_room,
    output wire tk_valid,
    output wire [4:0] tk_list,
    input wire [7:0] tk_txn,
    output reg pk_valid_q,
    output wire [1:0] pk_class,
    output reg ld_pend_q,
    output reg [1:0] ld_class_q,
    output reg [7:0] ld_txn_q,
    output reg ld_flush_q,
    output wire [364:0] ds_rdata
);

  localparam integer NCLS = 4;
  localparam integer DESC_W = 365;

  reg [4:0] ld_ptr_q;
  reg [4:0] pk_list_q;
  reg [1:0] ld_bank_q;

  // Pick a list a cycle ahead of its take, from flops alone. The list taken in this cycle
  // stays a candidate only with a second transaction waiting, and a class counts the
  // descriptors of this take and of the load landing now against its room.
  // Prefer lists whose head descriptor sits in another bank than the next write, which
  // takes the index after the head when a closed burst is waiting. Both preferences are
  // searched, and the late pending flag only selects between them.
  reg [31:0] ld_cand;
  reg [31:0] ld_pref_now;
  reg [31:0] ld_pref_after;
  reg ld_pick_valid;
  reg ld_now_valid;
  reg ld_after_valid;
  reg [4:0] ld_any_pick;
  reg [4:0] ld_now_pick;
  reg [4:0] ld_after_pick;
  reg [4:0] ld_pick;
  integer l;
  always @* begin
    for (l = 0; l < 32; l = l + 1) begin
      ld_cand[l] = pf_room[l%NCLS] &&
          ((pk_valid_q && (pk_list_q == l[4:0])) ? ls_ready2[l] : ls_ready[l]);
      ld_pref_now[l] = ld_cand[l] && !(pk_valid_q && (pk_list_q == l[4:0])) &&
          (ls_bank[2*l+:2] != dw_bank);
      ld_pref_after[l] = ld_cand[l] && !(pk_valid_q && (pk_list_q == l[4:0])) &&
          (ls_bank[2*l+:2] != dw_bank_after);
    end
    ld_pick_valid = 1'b0;
    ld_now_valid = 1'b0;
    ld_after_valid = 1'b0;
    ld_any_pick = ld_ptr_q;
    ld_now_pick = ld_ptr_q;
    ld_after_pick = ld_ptr_q;
    for (l = 31; l >= 0; l = l - 1) begin
      if (ld_cand[ld_ptr_q+l[4:0]]) begin
        ld_pick_valid = 1'b1;
        ld_any_pick   = ld_ptr_q + l[4:0];
      end
      if (ld_pref_now[ld_ptr_q+l[4:0]]) begin
        ld_now_valid = 1'b1;
        ld_now_pick  = ld_ptr_q + l[4:0];
      end
      if (ld_pref_after[ld_ptr_q+l[4:0]]) begin
        ld_after_valid = 1'b1;
        ld_after_pick  = ld_ptr_q + l[4:0];
      end
    end
    if (dw_pend) ld_pick = ld_after_valid ? ld_after_pick : ld_any_pick;
    else ld_pick = ld_now_valid ? ld_now_pick : ld_any_pick;
  end

  // Skip the take when a closed burst may write the descriptor bank it reads
  assign tk_valid = pk_valid_q && !(dw_pend && (ls_bank[2*pk_list_q+:2] == dw_bank));
  assign tk_list  = pk_list_q;
  assign pk_class = pk_list_q[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_ptr_q   <= 5'd0;
      pk_valid_q <= 1'b0;
      pk_list_q  <= 5'd0;
      ld_pend_q  <= 1'b0;
      ld_class_q <= 2'd0;
      ld_txn_q   <= 8'd0;
      ld_bank_q  <= 2'd0;
      ld_flush_q <= 1'b0;
    end else begin
      pk_valid_q <= ld_pick_valid;
      pk_list_q  <= ld_pick;
      if (ld_pick_valid) ld_ptr_q <= ld_pick + 5'd1;
      ld_pend_q  <= tk_valid;
      ld_flush_q <= lc_flush;
      if (tk_valid) begin
        ld_class_q <= tk_list[1:0];
        ld_txn_q   <= tk_txn;
        ld_bank_q  <= tk_txn[1:0];
      end
    end
  end

  // Split descriptors over four banks by index, so a write and a read share a cycle
  wire [4*DESC_W-1:0] ds_bank_rdata;
  genvar gd;
  generate
    for (gd = 0; gd < 4; gd = gd + 1) begin : g_desc
      wire ds_write = dw_valid && (dw_idx[1:0] == gd[1:0]);
      wire ds_read = tk_valid && (tk_txn[1:0] == gd[1:0]);
      tbl_ram_sp #(
          .DEPTH(64),
          .WIDTH(DESC_W),
          .AW   (6)
      ) u_desc (
          .clk  (clk),
          .ce   (ds_write || ds_read),
          .we   (ds_write),
          .addr (ds_write ? dw_idx[7:2] : tk_txn[7:2]),
          .wdata(dw_data),
          .rdata(ds_bank_rdata[DESC_W*gd+:DESC_W])
      );
    end
  endgenerate

  assign ds_rdata = ds_bank_rdata[DESC_W*ld_bank_q+:DESC_W];

endmodule
