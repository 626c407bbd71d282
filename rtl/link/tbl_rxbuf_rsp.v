// Receive buffer response stage

module tbl_rxbuf_rsp #(
    parameter integer NCONS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCONS-1:0] rs_accept,
    input wire [NCONS-1:0] rs_tail,
    input wire [NCONS*3-1:0] rs_vc,
    input wire [NCONS*2-1:0] rs_bank,
    input wire [NCONS*3-1:0] rs_first,
    input wire [NCONS*3-1:0] rs_tail_cnt,
    input wire [8*1024-1:0] rs_tail_row,
    input wire [4*1024-1:0] rs_bank_row,
    output wire [NCONS-1:0] rb_rsp_valid,
    output wire [NCONS*3-1:0] rb_rsp_vc,
    output wire [NCONS*1024-1:0] rb_rsp_row,
    output wire [NCONS*3-1:0] rb_rsp_first,
    output wire [NCONS*4-1:0] rb_rsp_count
);

  localparam integer RW = 1024;
  localparam integer VPG = 8 / NCONS;
  localparam integer VC_LOCAL_I = VPG - 1;
  localparam [2:0] VC_LOCAL = VC_LOCAL_I[2:0];

  integer g;

  // Pick each group's tail row among its own VCs (g * VPG onwards) by the
  // low bits of the VC. In the switch build every pick is a constant.
  reg [NCONS*RW-1:0] rs_tail_pick;

  always @* begin
    for (g = 0; g < NCONS; g = g + 1)
    rs_tail_pick[RW*g+:RW] = rs_tail_row[RW*(g*VPG+{29'd0, rs_vc[3*g+:3]&VC_LOCAL})+:RW];
  end

  // Register the accepted request
  reg [NCONS-1:0] rs_s1_valid_q;
  reg [NCONS-1:0] rs_s1_tail_q;
  reg [2:0] rs_s1_vc_q[0:NCONS-1];
  reg [2:0] rs_s1_first_q[0:NCONS-1];
  reg [3:0] rs_s1_count_q[0:NCONS-1];
  reg [1:0] rs_s1_bank_q[0:NCONS-1];
  reg [NCONS*RW-1:0] rs_s1_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_s1_valid_q <= {NCONS{1'b0}};
      rs_s1_tail_q  <= {NCONS{1'b0}};
      for (g = 0; g < NCONS; g = g + 1) begin
        rs_s1_vc_q[g] <= 3'd0;
        rs_s1_first_q[g] <= 3'd0;
        rs_s1_count_q[g] <= 4'd0;
        rs_s1_bank_q[g] <= 2'd0;
      end
    end else begin
      rs_s1_valid_q <= rs_accept;
      rs_s1_tail_q  <= rs_tail;
      for (g = 0; g < NCONS; g = g + 1) begin
        if (rs_accept[g]) begin
          rs_s1_vc_q[g] <= rs_vc[3*g+:3];
          rs_s1_first_q[g] <= rs_first[3*g+:3];
          rs_s1_bank_q[g] <= rs_bank[2*g+:2];
          if (rs_tail[g])
            rs_s1_count_q[g] <= {1'b0, rs_tail_cnt[3*g+:3]} - {1'b0, rs_first[3*g+:3]};
          else rs_s1_count_q[g] <= 4'd8 - {1'b0, rs_first[3*g+:3]};
        end
      end
    end
  end

  // Capture tail data now, because the row may move on next cycle
  always @(posedge clk) begin
    for (g = 0; g < NCONS; g = g + 1) begin
      if (rs_tail[g]) rs_s1_row_q[RW*g+:RW] <= rs_tail_pick[RW*g+:RW];
    end
  end

  // Return the row two cycles after the request
  reg [NCONS-1:0] rs_s2_valid_q;
  reg [NCONS-1:0] rs_s2_tail_q;
  reg [1:0] rs_s2_bank_q[0:NCONS-1];
  reg [2:0] rs_s2_vc_q[0:NCONS-1];
  reg [2:0] rs_s2_first_q[0:NCONS-1];
  reg [3:0] rs_s2_count_q[0:NCONS-1];
  reg [NCONS*RW-1:0] rs_s2_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_s2_valid_q <= {NCONS{1'b0}};
      rs_s2_tail_q  <= {NCONS{1'b0}};
      for (g = 0; g < NCONS; g = g + 1) begin
        rs_s2_bank_q[g] <= 2'd0;
        rs_s2_vc_q[g] <= 3'd0;
        rs_s2_first_q[g] <= 3'd0;
        rs_s2_count_q[g] <= 4'd0;
      end
    end else begin
      rs_s2_valid_q <= rs_s1_valid_q;
      for (g = 0; g < NCONS; g = g + 1) begin
        if (rs_s1_valid_q[g]) begin
          rs_s2_tail_q[g] <= rs_s1_tail_q[g];
          rs_s2_bank_q[g] <= rs_s1_bank_q[g];
          rs_s2_vc_q[g] <= rs_s1_vc_q[g];
          rs_s2_first_q[g] <= rs_s1_first_q[g];
          rs_s2_count_q[g] <= rs_s1_count_q[g];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < NCONS; g = g + 1) begin
      if (rs_s1_valid_q[g] && rs_s1_tail_q[g]) rs_s2_row_q[RW*g+:RW] <= rs_s1_row_q[RW*g+:RW];
    end
  end

  genvar gg;
  generate
    for (gg = 0; gg < NCONS; gg = gg + 1) begin : g_rsp
      assign rb_rsp_valid[gg] = rs_s2_valid_q[gg];
      assign rb_rsp_vc[3*gg+:3] = rs_s2_vc_q[gg];
      assign rb_rsp_first[3*gg+:3] = rs_s2_first_q[gg];
      assign rb_rsp_count[4*gg+:4] = rs_s2_count_q[gg];
      assign rb_rsp_row[RW*gg+:RW] = rs_s2_tail_q[gg] ? rs_s2_row_q[RW*gg+:RW] :
          rs_bank_row[RW*rs_s2_bank_q[gg]+:RW];
    end
  endgenerate

endmodule
