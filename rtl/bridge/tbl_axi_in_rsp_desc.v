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

  // Lowest set bit at or above a start position, wrapping, as a one-hot vector
  function automatic [31:0] first_from;
    input [31:0] vec;
    input [4:0] from;
    reg [31:0] upper;
    reg [31:0] pick;
    reg [31:0] below;
    integer d;
    begin
      upper = vec & ~((32'd1 << from) - 32'd1);
      pick  = (|upper) ? upper : vec;
      below = pick;
      for (d = 1; d < 32; d = d * 2) below = below | (below << d);
      first_from = pick & ~(below << 1);
    end
  endfunction

  function automatic [4:0] index_of;
    input [31:0] onehot;
    integer i;
    begin
      index_of = 5'd0;
      for (i = 0; i < 32; i = i + 1) if (onehot[i]) index_of = index_of | i[4:0];
    end
  endfunction

  // Pick a list a cycle ahead of its take, from flops alone. The list taken in this cycle
  // stays a candidate only with a second transaction waiting, and a class counts the
  // descriptors of this take and of the load landing now against its room.
  // Prefer lists whose head descriptor sits in another bank than the next write, which
  // takes the index after the head when a closed burst is waiting
  wire [1:0] dw_bank_ahead = dw_pend ? dw_bank_after : dw_bank;

  reg [31:0] ld_cand;
  reg [31:0] ld_pref;
  integer l;
  always @* begin
    for (l = 0; l < 32; l = l + 1) begin
      ld_cand[l] = pf_room[l%NCLS] &&
          ((pk_valid_q && (pk_list_q == l[4:0])) ? ls_ready2[l] : ls_ready[l]);
      ld_pref[l] = ld_cand[l] && !(pk_valid_q && (pk_list_q == l[4:0])) &&
          (ls_bank[2*l+:2] != dw_bank_ahead);
    end
  end

  // Search from the pointer up, wrapping, as the lowest set bit above the pointer or
  // else the lowest set bit of all. The pointer after the pick is encoded from the
  // rotated one-hot pick, so no adder follows the search.
  wire [31:0] ld_cand_oh = first_from(ld_cand, ld_ptr_q);
  wire [31:0] ld_pref_oh = first_from(ld_pref, ld_ptr_q);
  wire ld_pick_valid = |ld_cand;
  wire [31:0] ld_pick_oh = (|ld_pref) ? ld_pref_oh : ld_cand_oh;
  wire [4:0] ld_pick = ld_pick_valid ? index_of(ld_pick_oh) : ld_ptr_q;
  wire [4:0] ld_ptr_next = index_of({ld_pick_oh[30:0], ld_pick_oh[31]});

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
      if (ld_pick_valid) ld_ptr_q <= ld_ptr_next;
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
