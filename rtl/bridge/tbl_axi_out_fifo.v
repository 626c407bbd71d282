// Outbound bridge flop FIFO

module tbl_axi_out_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 2,
    parameter integer AW = 1,
    parameter integer SHIFT = 0
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire push,
    input wire [WIDTH-1:0] push_data,
    input wire pop,
    output wire [WIDTH-1:0] head,
    output wire empty,
    output wire full,
    output wire [AW:0] count
);

  reg [AW:0] count_q;

  assign empty = (count_q == {(AW + 1) {1'b0}});
  assign full  = (count_q == DEPTH[AW:0]);
  assign count = count_q;

  integer e;
  generate
    if (SHIFT != 0) begin : g_head
      // Keep the head in its own register, read straight from its flops, and the entries
      // behind it in a ring. Only the head changes on a pop, so the late pop chooses the
      // next value of one entry alone. A row pushed while the only entry is popped goes to
      // the head, and also to the ring, where it is skipped.
      localparam integer RING = DEPTH - 1;
      localparam [AW-1:0] RING_LAST = RING[AW-1:0] - 1'b1;
      // Kept as one vector so that synthesis builds flops, not a memory
      reg [RING*WIDTH-1:0] mem_q;
      reg [WIDTH-1:0] head_q;
      reg [AW-1:0] ring_wr_q;
      reg [AW-1:0] ring_rd_q;
      wire head_valid = (count_q != {(AW + 1) {1'b0}});
      wire ring_valid = (count_q > {{AW{1'b0}}, 1'b1});
      wire ring_push = push && head_valid;
      wire ring_pop = pop && (ring_valid || push);

      reg [WIDTH-1:0] ring_head;
      always @(*) begin
        ring_head = {WIDTH{1'b0}};
        for (e = 0; e < RING; e = e + 1) begin
          if (ring_rd_q == e[AW-1:0]) ring_head = mem_q[e*WIDTH+:WIDTH];
        end
      end

      wire [WIDTH-1:0] head_popped = ring_valid ? ring_head : push_data;
      wire [WIDTH-1:0] head_kept = (!head_valid && push) ? push_data : head_q;

      always @(posedge clk) begin
        head_q <= pop ? head_popped : head_kept;
        for (e = 0; e < RING; e = e + 1) begin
          if (ring_push && (ring_wr_q == e[AW-1:0])) mem_q[e*WIDTH+:WIDTH] <= push_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_wr_q <= {AW{1'b0}};
          ring_rd_q <= {AW{1'b0}};
        end else if (clear) begin
          ring_wr_q <= {AW{1'b0}};
          ring_rd_q <= {AW{1'b0}};
        end else begin
          if (ring_push) ring_wr_q <= (ring_wr_q == RING_LAST) ? {AW{1'b0}} : ring_wr_q + 1'b1;
          if (ring_pop) ring_rd_q <= (ring_rd_q == RING_LAST) ? {AW{1'b0}} : ring_rd_q + 1'b1;
        end
      end

      assign head = head_q;
    end else begin : g_ring
      // Kept as one vector so that synthesis builds flops, not a memory
      reg [DEPTH*WIDTH-1:0] mem_q;
      reg [AW-1:0] wr_ptr_q;
      reg [AW-1:0] rd_ptr_q;

      // Select the head by compare, so a depth that is not a power of two reads no missing
      // entry
      reg [WIDTH-1:0] head_sel;
      always @(*) begin
        head_sel = {WIDTH{1'b0}};
        for (e = 0; e < DEPTH; e = e + 1) begin
          if (rd_ptr_q == e[AW-1:0]) head_sel = mem_q[e*WIDTH+:WIDTH];
        end
      end

      assign head = head_sel;

      // Store entries
      always @(posedge clk) begin
        if (push) mem_q[wr_ptr_q*WIDTH+:WIDTH] <= push_data;
      end

      // Move pointers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q <= {AW{1'b0}};
          rd_ptr_q <= {AW{1'b0}};
        end else if (clear) begin
          wr_ptr_q <= {AW{1'b0}};
          rd_ptr_q <= {AW{1'b0}};
        end else begin
          if (push) wr_ptr_q <= (wr_ptr_q == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : wr_ptr_q + 1'b1;
          if (pop) rd_ptr_q <= (rd_ptr_q == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : rd_ptr_q + 1'b1;
        end
      end
    end
  endgenerate

  // Count entries
  // Both sums are made from the count alone and the late pop only selects one of them.
  wire [AW:0] count_up = count_q + 1'b1;
  wire [AW:0] count_down = count_q - 1'b1;
  wire [AW:0] count_popped = push ? count_q : count_down;
  wire [AW:0] count_kept = push ? count_up : count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= {(AW + 1) {1'b0}};
    else if (clear) count_q <= {(AW + 1) {1'b0}};
    else count_q <= pop ? count_popped : count_kept;
  end

endmodule
