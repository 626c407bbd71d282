// Outbound bridge write tracker and B channel

module tbl_axi_out_wtrk (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire alloc_valid,
    input wire alloc_fixed,
    input wire [5:0] alloc_id,
    input wire alloc_last,
    output wire [9:0] alloc_tag,
    output wire alloc_full,
    input wire [7:0] cpl_valid,
    input wire [79:0] cpl_tag,
    input wire [15:0] cpl_resp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    output wire [5:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire id_dec_valid,
    output wire [5:0] id_dec_id
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_TAG = 1024;

  reg [NUM_TAG-1:0] tag_done_q;
  reg [1:0] tag_resp_q[0:NUM_TAG-1];
  reg [NUM_TAG-1:0] tag_last_q;
  // Burst IDs per piece, kept as one vector so that synthesis builds flops
  reg [6*NUM_TAG-1:0] tag_id_q;

  reg [10:0] wt_alloc_q;
  reg [10:0] wt_valid_q;
  reg [10:0] wt_head_q;
  reg [1:0] wt_worst_q;

  wire b_empty;
  wire b_full;
  // The B queue is steered by full and empty alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] b_head;

  assign alloc_tag  = wt_alloc_q[9:0];
  assign alloc_full = (wt_alloc_q[10] != wt_head_q[10]) && (wt_alloc_q[9:0] == wt_head_q[9:0]);

  // Record the new piece a cycle after its tag is handed out, off the path from the source
  // ready. A piece taken in a flush cycle completes with SLVERR.
  reg al_valid_q;
  reg [9:0] al_tag_q;
  reg al_error_q;
  reg al_last_q;
  reg [5:0] al_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_valid_q <= 1'b0;
      al_tag_q   <= 10'd0;
      al_error_q <= 1'b0;
      al_last_q  <= 1'b0;
    end else begin
      al_valid_q <= alloc_valid;
      al_tag_q   <= alloc_tag;
      al_error_q <= alloc_fixed || lc_flush;
      al_last_q  <= alloc_last;
    end
  end

  always @(posedge clk) begin
    al_id_q <= alloc_id;
    if (al_valid_q) tag_id_q[6*al_tag_q+:6] <= al_id_q;
  end

  // Decode the completion lanes; a tag is answered at most once in a cycle
  reg [NUM_TAG-1:0] cpl_hit;
  reg [2*NUM_TAG-1:0] cpl_hit_resp;
  integer g;
  integer l;
  always @(*) begin
    for (g = 0; g < NUM_TAG; g = g + 1) begin
      cpl_hit[g] = 1'b0;
      cpl_hit_resp[2*g+:2] = 2'd0;
      for (l = 0; l < 8; l = l + 1) begin
        if (cpl_valid[l] && (cpl_tag[10*l+:10] == g[9:0])) begin
          cpl_hit[g] = 1'b1;
          cpl_hit_resp[2*g+:2] = cpl_hit_resp[2*g+:2] | cpl_resp[2*l+:2];
        end
      end
    end
  end

  // Track completion; a flush completes every open piece with SLVERR
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_done_q <= {NUM_TAG{1'b0}};
      tag_last_q <= {NUM_TAG{1'b0}};
      for (i = 0; i < NUM_TAG; i = i + 1) tag_resp_q[i] <= TBL_RESP_OKAY;
    end else begin
      for (i = 0; i < NUM_TAG; i = i + 1) begin
        if (lc_flush) begin
          if (!tag_done_q[i] || (al_valid_q && al_tag_q == i[9:0])) begin
            tag_done_q[i] <= 1'b1;
            tag_resp_q[i] <= TBL_RESP_SLVERR;
          end
        end else if (al_valid_q && al_tag_q == i[9:0]) begin
          tag_done_q[i] <= al_error_q;
          tag_resp_q[i] <= al_error_q ? TBL_RESP_SLVERR : TBL_RESP_OKAY;
        end else if (cpl_hit[i]) begin
          tag_done_q[i] <= 1'b1;
          tag_resp_q[i] <= cpl_hit_resp[2*i+:2];
        end
        if (al_valid_q && al_tag_q == i[9:0]) tag_last_q[i] <= al_last_q;
      end
    end
  end

  // Retire the oldest piece and fold its status into the burst
  wire [9:0] head_tag = wt_head_q[9:0];
  wire [1:0] head_resp = tag_resp_q[head_tag];
  wire [1:0] worst = (head_resp > wt_worst_q) ? head_resp : wt_worst_q;
  wire head_last = tag_last_q[head_tag];
  // Only recorded pieces are walked, so a stale done bit of a reused tag is never seen
  wire retire = (wt_valid_q != wt_head_q) && tag_done_q[head_tag] && !(head_last && b_full);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_alloc_q <= 11'd0;
      wt_valid_q <= 11'd0;
      wt_head_q  <= 11'd0;
      wt_worst_q <= TBL_RESP_OKAY;
    end else begin
      if (alloc_valid) wt_alloc_q <= wt_alloc_q + 11'd1;
      if (al_valid_q) wt_valid_q <= wt_valid_q + 11'd1;
      if (retire) begin
        wt_head_q  <= wt_head_q + 11'd1;
        wt_worst_q <= head_last ? TBL_RESP_OKAY : worst;
      end
    end
  end

  // Release the burst's ID a cycle later, off the path that picks the next beat
  reg dec_valid_q;
  reg [5:0] dec_id_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
      dec_id_q <= 6'd0;
    end else begin
      dec_valid_q <= retire && head_last;
      dec_id_q <= tag_id_q[6*head_tag+:6];
    end
  end
  assign id_dec_valid = dec_valid_q;
  assign id_dec_id = dec_id_q;

  tbl_axi_out_fifo #(
      .WIDTH(8),
      .DEPTH(2),
      .AW   (1)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (retire && head_last),
      .push_data({tag_id_q[6*head_tag+:6], worst}),
      .pop      (s_axi_bvalid && s_axi_bready),
      .head     (b_head),
      .empty    (b_empty),
      .full     (b_full),
      .count    (b_count)
  );

  assign s_axi_bvalid = !b_empty;
  assign {s_axi_bid, s_axi_bresp} = b_head;

endmodule
