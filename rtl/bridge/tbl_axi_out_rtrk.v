// Outbound bridge read tracker and R channel

module tbl_axi_out_rtrk (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire alloc_valid,
    input wire alloc_fixed,
    input wire [5:0] alloc_id,
    input wire [7:0] alloc_beat_addr,
    input wire [2:0] alloc_size,
    input wire [7:0] alloc_beats_m1,
    input wire alloc_last,
    output wire [7:0] alloc_tag,
    output wire alloc_full,
    input wire [7:0] cpl_valid,
    input wire [63:0] cpl_tag,
    input wire [15:0] cpl_resp,
    input wire [3:0] rw_valid,
    input wire [31:0] rw_tag,
    input wire [2047:0] rw_data,
    output wire s_axi_rvalid,
    input wire s_axi_rready,
    output wire [5:0] s_axi_rid,
    output wire [511:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_TAG = 256;
  localparam integer OUT_W = 6 + 2 + 1 + 512;

  wire [25:0] tag_fields;
  reg [NUM_TAG-1:0] tag_done_q;
  reg [1:0] tag_resp_q[0:NUM_TAG-1];

  reg [8:0] fresh_tag_q;

  reg cur_valid_q;
  reg [7:0] cur_tag_q;
  reg [7:0] cur_addr_q;
  reg [7:0] cur_left_q;
  reg [2:0] cur_size_q;
  reg cur_last_q;
  reg [5:0] cur_id_q;
  reg [1:0] cur_resp_q;

  reg rd_valid_s1;
  reg [1:0] rd_bank_s1;
  reg rd_err_s1;
  reg [5:0] rd_id_s1;
  reg [1:0] rd_resp_s1;
  reg rd_last_s1;

  wire [2:0] out_count;
  wire out_empty;
  // Beats are issued against the count, so the full flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] out_head;
  wire [511:0] bank_rdata[0:3];

  // Hand out tags never used since reset first, then freed ones
  wire free_empty;
  // The free list holds at most every tag, so it never overflows
  /* verilator lint_off UNUSEDSIGNAL */
  wire free_full;
  wire [8:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] free_head;
  wire fresh_left = !fresh_tag_q[8];
  wire retire;
  wire [7:0] retire_tag;
  assign alloc_tag  = fresh_left ? fresh_tag_q[7:0] : free_head;
  assign alloc_full = !fresh_left && free_empty;

  tbl_axi_out_fifo #(
      .WIDTH(8),
      .DEPTH(NUM_TAG),
      .AW   (8)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (retire),
      .push_data(retire_tag),
      .pop      (alloc_valid && !fresh_left),
      .head     (free_head),
      .empty    (free_empty),
      .full     (free_full),
      .count    (free_count)
  );

  // Record the new piece a cycle after its tag is handed out, off the path from the source
  // ready. A piece taken in a flush cycle completes with SLVERR.
  reg allocated_valid_q;
  reg [7:0] allocated_tag_q;
  reg allocated_error_q;
  reg allocated_last_q;
  reg [7:0] allocated_beat_addr_q;
  reg [2:0] allocated_size_q;
  reg [7:0] allocated_beats_m1_q;
  reg [5:0] allocated_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_valid_q <= 1'b0;
      allocated_tag_q   <= 8'd0;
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
    allocated_beat_addr_q <= alloc_beat_addr;
    allocated_size_q <= alloc_size;
    allocated_beats_m1_q <= alloc_beats_m1;
    allocated_id_q <= alloc_id;
  end

  // Keep each piece's beat address, size, beat count, ID and last flag, read at the ready
  // queue head's next value
  // A tag reaches the queue head a cycle after its fields are written at the earliest, so a
  // read never meets the write of its own entry and needs no forwarding.
  wire [7:0] rdy_tag_next;

  tbl_ram_2p #(
      .DEPTH(NUM_TAG),
      .WIDTH(26),
      .AW   (8),
      .BYPASS(0)
  ) u_tag_ram (
      .clk(clk),
      .wr_en(allocated_valid_q),
      .wr_addr(allocated_tag_q),
      .wr_data({
        allocated_last_q,
        allocated_id_q,
        allocated_beats_m1_q,
        allocated_size_q,
        allocated_beat_addr_q
      }),
      .rd_en(1'b1),
      .rd_addr(rdy_tag_next),
      .rd_data(tag_fields)
  );

  integer i;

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
        if (cpl_valid[l] && (cpl_tag[8*l+:8] == g[7:0])) begin
          cpl_hit[g] = 1'b1;
          cpl_hit_resp[2*g+:2] = cpl_hit_resp[2*g+:2] | cpl_resp[2*l+:2];
        end
      end
    end
  end

  // Track completion; a flush completes every open tag with SLVERR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_done_q <= {NUM_TAG{1'b0}};
      for (i = 0; i < NUM_TAG; i = i + 1) tag_resp_q[i] <= TBL_RESP_OKAY;
    end else begin
      for (i = 0; i < NUM_TAG; i = i + 1) begin
        if (lc_flush) begin
          if (!tag_done_q[i] || (allocated_valid_q && allocated_tag_q == i[7:0])) begin
            tag_done_q[i] <= 1'b1;
            tag_resp_q[i] <= TBL_RESP_SLVERR;
          end
        end else if (allocated_valid_q && allocated_tag_q == i[7:0]) begin
          tag_done_q[i] <= allocated_error_q;
          tag_resp_q[i] <= allocated_error_q ? TBL_RESP_SLVERR : TBL_RESP_OKAY;
        end else if (cpl_hit[i]) begin
          tag_done_q[i] <= 1'b1;
          tag_resp_q[i] <= cpl_hit_resp[2*i+:2];
        end
      end
    end
  end

  // Issue the beats of the current piece. Its response is copied when it is taken, because a
  // piece that is done never changes again.
  wire cur_err = cur_resp_q[1];
  wire [1:0] cur_bank = cur_addr_q[7:6];
  wire cur_final = (cur_left_q == 8'd0);
  wire out_room = (out_count + {2'b00, rd_valid_s1}) < 3'd4;
  wire beat_go = cur_valid_q && out_room && (cur_err || !rw_valid[cur_bank]);
  assign retire = beat_go && cur_final;
  assign retire_tag = cur_tag_q;

  // Take the next answered piece as the current one ends
  wire rdy_valid;
  wire [7:0] head_tag;
  wire load = (!cur_valid_q || retire) && rdy_valid;
  // Reads keep no class per ID
  /* verilator lint_off UNUSEDSIGNAL */
  wire id_drain;
  /* verilator lint_on UNUSEDSIGNAL */

  tbl_axi_out_order #(
      .TAG_W  (8),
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
      .retire_tag  (cur_tag_q),
      .retire_id   (cur_id_q),
      .retire_drain(id_drain),
      .rdy_valid   (rdy_valid),
      .rdy_tag     (head_tag),
      .rdy_tag_next(rdy_tag_next),
      .rdy_pop     (load)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_tag_q <= 9'd0;
    end else if (alloc_valid && fresh_left) begin
      fresh_tag_q <= fresh_tag_q + 9'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_tag_q <= 8'd0;
      cur_addr_q <= 8'd0;
      cur_left_q <= 8'd0;
      cur_size_q <= 3'd0;
      cur_last_q <= 1'b0;
      cur_id_q <= 6'd0;
      cur_resp_q <= 2'd0;
    end else begin
      if (load) begin
        cur_valid_q <= 1'b1;
        cur_tag_q <= head_tag;
        {cur_last_q, cur_id_q, cur_left_q, cur_size_q, cur_addr_q} <= tag_fields;
        cur_resp_q <= tag_resp_q[head_tag];
      end else if (beat_go) begin
        if (cur_final) cur_valid_q <= 1'b0;
        cur_addr_q <= cur_addr_q + (8'd1 << cur_size_q);
        cur_left_q <= cur_left_q - 8'd1;
      end
    end
  end

  // Read-data buffer: one bank per 64 B row of the tag's 256 B slot
  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_bank
      wire bank_wr = rw_valid[q];
      wire bank_rd = beat_go && !cur_err && (cur_bank == q);
      tbl_ram_sp #(
          .DEPTH(256),
          .WIDTH(512),
          .AW   (8)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_wr || bank_rd),
          .we   (bank_wr),
          .addr (bank_wr ? rw_tag[8*q+:8] : cur_tag_q),
          .wdata(rw_data[512*q+:512]),
          .rdata(bank_rdata[q])
      );
    end
  endgenerate

  // Carry the beat through the RAM read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_bank_s1  <= 2'd0;
      rd_err_s1   <= 1'b0;
      rd_id_s1    <= 6'd0;
      rd_resp_s1  <= 2'd0;
      rd_last_s1  <= 1'b0;
    end else begin
      rd_valid_s1 <= beat_go;
      if (beat_go) begin
        rd_bank_s1 <= cur_bank;
        rd_err_s1  <= cur_err;
        rd_id_s1   <= cur_id_q;
        rd_resp_s1 <= cur_resp_q;
        rd_last_s1 <= cur_last_q && cur_final;
      end
    end
  end

  // Error beats carry zero data
  wire [511:0] beat_data = rd_err_s1 ? {512{1'b0}} : bank_rdata[rd_bank_s1];

  tbl_axi_out_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(4),
      .AW   (2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (rd_valid_s1),
      .push_data({rd_id_s1, rd_resp_s1, rd_last_s1, beat_data}),
      .pop      (s_axi_rvalid && s_axi_rready),
      .head     (out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign s_axi_rvalid = !out_empty;
  assign {s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_rdata} = out_head;

endmodule
