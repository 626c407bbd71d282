// Two-port RAM wrapper

module tbl_ram_2p #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 38,
    parameter integer AW = 8,
    parameter integer BYPASS = 1
) (
    input wire clk,
    input wire wr_en,
    input wire [AW-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire rd_en,
    input wire [AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  localparam integer USE_FLOPS = (DEPTH * WIDTH <= 4096) ? 1 : 0;
  localparam integer MACRO_D = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam integer MACRO_W = (MACRO_D == 32) ? 46 : 64;
  localparam integer MACRO_AW = (MACRO_D == 32) ? 5 : (MACRO_D == 64) ? 6 : 7;
  localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer PAD_W = COLS * MACRO_W;
  localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (USE_FLOPS == 1) begin : g_flops
      // Small arrays stay in flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;
      wire hit = (BYPASS != 0) && wr_en && (wr_addr == rd_addr);
      always @(posedge clk) begin
        if (wr_en) mem_q[wr_addr] <= wr_data;
        if (rd_en) rdata_q <= hit ? wr_data : mem_q[rd_addr];
      end
      assign rd_data = rdata_q;
    end else begin : g_macro
      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      wire [PAD_W*ROWS-1:0] rd_all;
      wire [MACRO_AW-1:0] row_waddr;
      wire [MACRO_AW-1:0] row_raddr;
      if (AW >= MACRO_AW) begin : g_addr
        assign row_waddr = wr_addr[MACRO_AW-1:0];
        assign row_raddr = rd_addr[MACRO_AW-1:0];
      end else begin : g_addr_short
        assign row_waddr = {{(MACRO_AW - AW) {1'b0}}, wr_addr};
        assign row_raddr = {{(MACRO_AW - AW) {1'b0}}, rd_addr};
      end
      wire [SEL_W-1:0] wr_sel;
      wire [SEL_W-1:0] rd_sel;
      reg  [SEL_W-1:0] rd_sel_q;
      if (ROWS > 1) begin : g_sel
        assign wr_sel = wr_addr[MACRO_AW+SEL_W-1:MACRO_AW];
        assign rd_sel = rd_addr[MACRO_AW+SEL_W-1:MACRO_AW];
      end else begin : g_nosel
        assign wr_sel = 1'b0;
        assign rd_sel = 1'b0;
      end

      // Forward the data written to the entry being read
      // The macros do not define a read of the entry written on the same edge, so the
      // wrapper keeps its own copy of every write and returns it instead. The copy is taken
      // on the write alone, which keeps a late read address off its enable.
      reg bypass_q;
      reg [WIDTH-1:0] bypass_data_q;
      wire bypass = (BYPASS != 0) && rd_en && wr_en && (rd_addr == wr_addr);
      always @(posedge clk) begin
        if (rd_en) begin
          rd_sel_q <= rd_sel;
          bypass_q <= bypass;
        end
        if (wr_en) bypass_data_q <= wr_data;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_wen = wr_en && (wr_sel == r);
        wire row_ren = rd_en && (rd_sel == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (MACRO_D == 32) begin : g_m32
            fakeregfile_32x46 u_mem (
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (row_raddr),
                .rdata_out(rd_all[r*PAD_W+c*MACRO_W+:MACRO_W]),
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (row_waddr),
                .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end else if (MACRO_D == 64) begin : g_m64
            fakeregfile_64x64 u_mem (
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (row_raddr),
                .rdata_out(rd_all[r*PAD_W+c*MACRO_W+:MACRO_W]),
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (row_waddr),
                .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end else begin : g_m128
            fakeregfile_128x64 u_mem (
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (row_raddr),
                .rdata_out(rd_all[r*PAD_W+c*MACRO_W+:MACRO_W]),
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (row_waddr),
                .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end
        end
      end

      wire [PAD_W-1:0] rd_row;
      if (ROWS > 1) begin : g_rdmux
        assign rd_row = rd_all[rd_sel_q*PAD_W+:PAD_W];
      end else begin : g_rdone
        wire unused_rd_sel = rd_sel_q;
        assign rd_row = rd_all;
      end
      assign rd_data = bypass_q ? bypass_data_q : rd_row[WIDTH-1:0];

      // Pad columns past the width are written as zero and never read
      if (PAD_W > WIDTH) begin : g_pad
        wire unused_pad = ^rd_row[PAD_W-1:WIDTH];
      end
    end
  endgenerate

endmodule
