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
    output wire drain_valid,
    output wire [5:0] drain_id,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    output wire [5:0] s_axi_bid,
    output wire [1:0] s_axi_bresp
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_TAG = 1024;

  reg [NUM_TAG-1:0] tag_done_q;
  reg [1:0] tag_resp_q[0:NUM_TAG-1];
  wire [6:0] tag_fields;

  reg [10:0] fresh_tag_q;
  reg [1:0] wt_worst_q[0:63];

  wire b_empty;
  wire b_full;
  // The B queue is steered by full and empty alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] b_head;

  // Hand out tags never used since reset first, then freed ones
  wire free_empty;
  wire [9:0] free_head;
  wire fresh_left = !fresh_tag_q[10];
  wire retire;
  reg [9:0] retire_tag_q;
  assign alloc_tag  = fresh_left ? fresh_tag_q[9:0] : free_head;
  assign alloc_full = !fresh_left && free_empty;

  tbl_axi_out_tag_pool #(
      .WIDTH(10),
      .DEPTH(NUM_TAG)
  ) u_free_pool (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (retire),
      .push_tag(retire_tag_q),
      .pop     (alloc_valid && !fresh_left),
      .head    (free_head),
      .empty   (free_empty)
  );

  // Record the new piece a cycle after its tag is handed out, off the path from the source
  // ready. A piece taken in a flush cycle completes with SLVERR.
  reg allocated_valid_q;
  reg [9:0] allocated_tag_q;
  reg allocated_error_q;
  reg allocated_last_q;
  reg [5:0] allocated_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_valid_q <= 1'b0;
      allocated_tag_q   <= 10'd0;
      allocated_error_q <= 1'b0;
      allocated_last_q  <= 1'b0;
    end else begin
      allocated_valid_q <= alloc_valid;
      allocated_tag_q   <= alloc_tag;
      allocated_error_q <= alloc_fixed || lc_flush;
      allocated_last_q  <= alloc_last;
    end
  end

  always @(posedge clk) begin
    allocated_id_q <= alloc_id;
  end

  // Keep each piece's ID and last flag, read at the ready queue head's next value
  // A tag reaches the queue head a cycle after its fields are written at the earliest, so a
  // read never meets the write of its own entry and needs no forwarding.
  wire [9:0] rdy_tag_next;

  tbl_ram_2p #(
      .DEPTH(NUM_TAG),
      .WIDTH(7),
      .AW   (10),
      .BYPASS(0)
  ) u_tag_ram (
      .clk    (clk),
      .wr_en  (allocated_valid_q),
      .wr_addr(allocated_tag_q),
      .wr_data({allocated_last_q, allocated_id_q}),
      .rd_en  (1'b1),
      .rd_addr(rdy_tag_next),
      .rd_data(tag_fields)
  );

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
      for (i = 0; i < NUM_TAG; i = i + 1) tag_resp_q[i] <= TBL_RESP_OKAY;
    end else begin
      for (i = 0; i < NUM_TAG; i = i + 1) begin
        if (lc_flush) begin
          if (!tag_done_q[i] || (allocated_valid_q && allocated_tag_q == i[9:0])) begin
            tag_done_q[i] <= 1'b1;
            tag_resp_q[i] <= TBL_RESP_SLVERR;
          end
        end else if (allocated_valid_q && allocated_tag_q == i[9:0]) begin
          tag_done_q[i] <= allocated_error_q;
          tag_resp_q[i] <= allocated_error_q ? TBL_RESP_SLVERR : TBL_RESP_OKAY;
        end else if (cpl_hit[i]) begin
          tag_done_q[i] <= 1'b1;
          tag_resp_q[i] <= cpl_hit_resp[2*i+:2];
        end
      end
    end
  end

  // Take answered pieces one per cycle, reading what the retire step needs
  wire rdy_valid;
  wire [9:0] rdy_tag;
  reg retire_valid_q;
  reg [5:0] retire_id_q;
  reg retire_last_q;
  reg [1:0] retire_resp_q;
  assign retire = retire_valid_q && !(retire_last_q && b_full);
  wire take = rdy_valid && (!retire_valid_q || retire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_tag_q   <= 10'd0;
      retire_id_q    <= 6'd0;
      retire_last_q  <= 1'b0;
      retire_resp_q  <= TBL_RESP_OKAY;
    end else if (take) begin
      retire_valid_q <= 1'b1;
      retire_tag_q   <= rdy_tag;
      retire_id_q    <= tag_fields[5:0];
      retire_last_q  <= tag_fields[6];
      retire_resp_q  <= tag_resp_q[rdy_tag];
    end else if (retire) begin
      retire_valid_q <= 1'b0;
    end
  end

  tbl_axi_out_order #(
      .TAG_W  (10),
      .NUM_TAG(NUM_TAG)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (allocated_valid_q),
      .alloc_tag   (allocated_tag_q),
      .alloc_id    (allocated_id_q),
      .alloc_done  (allocated_error_q || lc_flush),
      .tag_done    (tag_done_q),
      .tag_hit     (cpl_hit),
      .cpl_valid   (cpl_valid),
      .cpl_tag     (cpl_tag),
      .retire_valid(retire),
      .retire_tag  (retire_tag_q),
      .retire_id   (retire_id_q),
      .retire_drain(drain_valid),
      .rdy_valid   (rdy_valid),
      .rdy_tag     (rdy_tag),
      .rdy_tag_next(rdy_tag_next),
      .rdy_pop     (take)
  );

  assign drain_id = retire_id_q;

  // Fold each piece's status into its burst, whose pieces retire in request order
  wire [1:0] id_worst = wt_worst_q[retire_id_q];
  wire [1:0] worst = (retire_resp_q > id_worst) ? retire_resp_q : id_worst;

  integer w;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_tag_q <= 11'd0;
      for (w = 0; w < 64; w = w + 1) wt_worst_q[w] <= TBL_RESP_OKAY;
    end else begin
      if (alloc_valid && fresh_left) fresh_tag_q <= fresh_tag_q + 11'd1;
      if (retire) wt_worst_q[retire_id_q] <= retire_last_q ? TBL_RESP_OKAY : worst;
    end
  end

  tbl_axi_out_fifo #(
      .WIDTH(8),
      .DEPTH(2),
      .AW   (1)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (retire && retire_last_q),
      .push_data({retire_id_q, worst}),
      .pop      (s_axi_bvalid && s_axi_bready),
      .head     (b_head),
      .empty    (b_empty),
      .full     (b_full),
      .count    (b_count)
  );

  assign s_axi_bvalid = !b_empty;
  assign {s_axi_bid, s_axi_bresp} = b_head;

endmodule
