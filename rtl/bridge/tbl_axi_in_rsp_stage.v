// Inbound bridge read-data staging

module tbl_axi_in_rsp_stage (
    input wire clk,
    input wire rst_n,
    input wire sw_valid,
    input wire [7:0] sw_idx,
    input wire [1023:0] m_axi_rdata,
    input wire [7:0] em_req,
    input wire [15:0] em_req_bank,
    input wire [47:0] em_req_row,
    output reg [7:0] em_gnt,
    output wire [4095:0] sg_rdata
);

  localparam integer NBANK = 4;
  localparam integer NREQ = 8;

  // Delay data two cycles, in step with the registered response channel
  reg [1023:0] sg_rdata_q;
  reg [1023:0] sg_wdata_q;
  always @(posedge clk) begin
    sg_rdata_q <= m_axi_rdata;
    sg_wdata_q <= sg_rdata_q;
  end

  reg [2:0] sg_rr_q;

  // Hold back a read beat for one cycle when an emitter wants its bank. The held beat is
  // written first in the next cycle, so one holding register is enough.
  reg wb_valid_q;
  reg [7:0] wb_idx_q;
  reg [1023:0] wb_data_q;
  reg [NBANK-1:0] sg_busy;
  reg [NBANK-1:0] sg_held;
  reg [NBANK-1:0] sg_want;
  reg sg_defer;
  integer a;
  integer q;
  always @* begin
    sg_defer = 1'b0;
    for (a = 0; a < NBANK; a = a + 1) begin
      sg_held[a] = wb_valid_q && (wb_idx_q[1:0] == a[1:0]);
      sg_want[a] = 1'b0;
      for (q = 0; q < NREQ; q = q + 1) begin
        if (em_req[q] && (em_req_bank[2*q+:2] == a[1:0])) sg_want[a] = 1'b1;
      end
      sg_busy[a] = sg_held[a] || (sw_valid && (sw_idx[1:0] == a[1:0]) && !sg_want[a]);
      if (sw_valid && (sw_idx[1:0] == a[1:0]) && (sg_held[a] || sg_want[a])) sg_defer = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_valid_q <= 1'b0;
    else wb_valid_q <= sg_defer;
  end

  always @(posedge clk) begin
    if (sg_defer) begin
      wb_idx_q  <= sw_idx;
      wb_data_q <= sg_wdata_q;
    end
  end

  // Grant the banks left to the emitters
  reg [NBANK-1:0] sg_rd;
  reg [5:0] sg_raddr[0:NBANK-1];
  reg [2:0] sg_cand;
  always @* begin
    em_gnt = {NREQ{1'b0}};
    for (a = 0; a < NBANK; a = a + 1) begin
      sg_rd[a] = 1'b0;
      sg_raddr[a] = 6'd0;
      for (q = 0; q < NREQ; q = q + 1) begin
        sg_cand = sg_rr_q + q[2:0];
        if (!sg_busy[a] && !sg_rd[a] && em_req[sg_cand] &&
            (em_req_bank[2*sg_cand+:2] == a[1:0])) begin
          sg_rd[a] = 1'b1;
          sg_raddr[a] = em_req_row[6*sg_cand+:6];
          em_gnt[sg_cand] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sg_rr_q <= 3'd0;
    else sg_rr_q <= sg_rr_q + 3'd1;
  end

  genvar gb;
  generate
    for (gb = 0; gb < NBANK; gb = gb + 1) begin : g_bank
      tbl_ram_sp #(
          .DEPTH(64),
          .WIDTH(1024),
          .AW   (6)
      ) u_stage (
          .clk  (clk),
          .ce   (sg_busy[gb] || sg_rd[gb]),
          .we   (sg_busy[gb]),
          .addr (sg_held[gb] ? wb_idx_q[7:2] : sg_busy[gb] ? sw_idx[7:2] : sg_raddr[gb]),
          .wdata(sg_held[gb] ? wb_data_q : sg_wdata_q),
          .rdata(sg_rdata[1024*gb+:1024])
      );
    end
  endgenerate

endmodule
