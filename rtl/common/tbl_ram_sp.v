// Single-port RAM wrapper

module tbl_ram_sp #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 1024,
    parameter integer AW = 8
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [AW-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  localparam integer MACRO_W = 256;
  localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer PAD_W = COLS * MACRO_W;
  localparam integer USE_FLOPS = (DEPTH * WIDTH <= 4096) ? 1 : 0;
  localparam integer MACRO_D = (DEPTH <= 64) ? 64 : 256;
  localparam integer MACRO_AW = (DEPTH <= 64) ? 6 : 8;
  localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (USE_FLOPS == 1) begin : g_flops
      // Small arrays stay in flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;
      always @(posedge clk) begin
        if (ce && we) mem_q[addr] <= wdata;
        if (ce && !we) rdata_q <= mem_q[addr];
      end
      assign rdata = rdata_q;
    end else begin : g_macro
      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      wire [PAD_W*ROWS-1:0] rd_all;
      wire [MACRO_AW-1:0] row_addr;
      if (AW >= MACRO_AW) begin : g_addr
        assign row_addr = addr[MACRO_AW-1:0];
      end else begin : g_addr_short
        assign row_addr = {{(MACRO_AW - AW) {1'b0}}, addr};
      end
      wire [SEL_W-1:0] row_sel;
      reg [SEL_W-1:0] row_sel_q;
      if (ROWS > 1) begin : g_sel
        assign row_sel = addr[MACRO_AW+SEL_W-1:MACRO_AW];
      end else begin : g_nosel
        assign row_sel = 1'b0;
      end

      // Remember which macro row answers the read
      always @(posedge clk) begin
        if (ce && !we) row_sel_q <= row_sel;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_ce = ce && (row_sel == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (MACRO_D == 64) begin : g_m64
            fakeram7_64x256 u_mem (
                .clk   (clk),
                .ce_in (row_ce),
                .we_in (we),
                .addr_in(row_addr),
                .wd_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out(rd_all[r*PAD_W+c*MACRO_W+:MACRO_W])
            );
          end else begin : g_m256
            fakeram7_256x256 u_mem (
                .clk   (clk),
                .ce_in (row_ce),
                .we_in (we),
                .addr_in(row_addr),
                .wd_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out(rd_all[r*PAD_W+c*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      wire [PAD_W-1:0] rd_sel;
      if (ROWS > 1) begin : g_rdmux
        assign rd_sel = rd_all[row_sel_q*PAD_W+:PAD_W];
      end else begin : g_rdone
        wire unused_row_sel = row_sel_q;
        assign rd_sel = rd_all;
      end
      assign rdata = rd_sel[WIDTH-1:0];

      // Pad columns past the width are written as zero and never read
      if (PAD_W > WIDTH) begin : g_pad
        wire unused_pad = ^rd_sel[PAD_W-1:WIDTH];
      end
    end
  endgenerate

endmodule
