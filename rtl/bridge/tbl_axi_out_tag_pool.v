// Outbound bridge free tag pool

module tbl_axi_out_tag_pool #(
    parameter integer WIDTH = 10,
    parameter integer DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire [WIDTH-1:0] push_tag,
    input wire pop,
    output wire [WIDTH-1:0] head,
    output wire empty
);

  localparam integer STAGE = 3;

  // Freed tags are written to the RAM and read back into a stage of three flops, which
  // hands them out. Tags leave in no particular order, so a tag is never written straight
  // into the stage.
  reg [WIDTH-1:0] ram_wr_q;
  reg [WIDTH-1:0] ram_rd_q;
  reg [WIDTH:0] ram_count_q;
  reg read_q;
  reg [WIDTH-1:0] stage_q[0:STAGE-1];
  reg [1:0] stage_count_q;
  wire [WIDTH-1:0] ram_data;

  // Read the RAM while the stage and the read in flight leave room
  // The decision uses registers alone, so the late pop never reaches the RAM.
  wire read = (ram_count_q != {(WIDTH + 1) {1'b0}}) &&
      ({1'b0, stage_count_q} + {2'b00, read_q} < STAGE[2:0]);

  tbl_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW   (WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(ram_wr_q),
      .wr_data(push_tag),
      .rd_en  (read),
      .rd_addr(ram_rd_q),
      .rd_data(ram_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_q <= {WIDTH{1'b0}};
      ram_rd_q <= {WIDTH{1'b0}};
      ram_count_q <= {(WIDTH + 1) {1'b0}};
      read_q <= 1'b0;
    end else begin
      if (push) ram_wr_q <= ram_wr_q + 1'b1;
      if (read) ram_rd_q <= ram_rd_q + 1'b1;
      ram_count_q <= ram_count_q + {{WIDTH{1'b0}}, push} - {{WIDTH{1'b0}}, read};
      read_q <= read;
    end
  end

  // Shift the stage on a pop and append the tag read in the cycle before
  // Both next values of each entry are made from flops and the RAM output, and the late pop
  // only selects.
  reg [WIDTH-1:0] stage_kept[0:STAGE-1];
  reg [WIDTH-1:0] stage_popped[0:STAGE-1];
  integer e;
  always @(*) begin
    for (e = 0; e < STAGE; e = e + 1) begin
      stage_kept[e] = (read_q && (stage_count_q == e[1:0])) ? ram_data : stage_q[e];
      if (read_q && (stage_count_q == e[1:0] + 2'd1)) stage_popped[e] = ram_data;
      else if (e < STAGE - 1) stage_popped[e] = stage_q[e+1];
      else stage_popped[e] = stage_q[e];
    end
  end

  wire [1:0] count_kept = stage_count_q + {1'b0, read_q};
  wire [1:0] count_popped = stage_count_q + {1'b0, read_q} - 2'd1;

  always @(posedge clk) begin
    for (e = 0; e < STAGE; e = e + 1) stage_q[e] <= pop ? stage_popped[e] : stage_kept[e];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_count_q <= 2'd0;
    else stage_count_q <= pop ? count_popped : count_kept;
  end

  assign head  = stage_q[0];
  assign empty = (stage_count_q == 2'd0);

endmodule
