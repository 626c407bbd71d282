// Outbound bridge read-data bank write

module tbl_axi_out_rsp_bank (
    input wire clk,
    input wire [1023:0] wb_row_q,
    input wire [1:0] wb_vc_q,
    input wire [15:0] wb_valid_q,
    input wire [7:0] wb_keep_q,
    input wire [31:0] wb_banks_q,
    input wire [3:0] wb_c_banks_q,
    input wire [1:0] wb_c_port_q,
    input wire [7:0] wb_c_tag_q,
    input wire [2:0] wb_c_rot_q,
    input wire [3:0] wb_c_slot_q,
    input wire wb_save_q,
    input wire [3:0] wb_save_bank_q,
    output wire [15:0] sg_bank_valid,
    output wire [127:0] sg_bank_tag,
    output wire [8191:0] sg_bank_data
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  integer p;
  integer q;
  integer k;
  // Give every bank of every port its writer, the rotation from row slots to block slots and
  // the slots that come from the VC's open RAM row
  reg [127:0] wb_bank_tag;
  reg [47:0] wb_bank_rot;
  reg [63:0] wb_bank_part;
  reg [1:0] wb_port;
  reg [7:0] wb_tag;
  reg [2:0] wb_slot;
  integer j;
  always @(*) begin
    for (p = 0; p < 4; p = p + 1) begin
      for (q = 0; q < 4; q = q + 1) begin
        wb_bank_tag[8*(4*p+q)+:8]  = 8'd0;
        wb_bank_rot[3*(4*p+q)+:3]  = 3'd0;
        wb_bank_part[4*(4*p+q)+:4] = 4'd0;
        if (wb_c_banks_q[q] && (wb_c_port_q == p[1:0])) begin
          wb_bank_tag[8*(4*p+q)+:8] = wb_c_tag_q;
          wb_bank_rot[3*(4*p+q)+:3] = wb_c_rot_q;
          if (q[1:0] == wb_c_slot_q[3:2]) begin
            for (j = 0; j < 4; j = j + 1) wb_bank_part[4*(4*p+q)+j] = (j[1:0] < wb_c_slot_q[1:0]);
          end
        end
        for (k = 0; k < 8; k = k + 1) begin
          wb_port = wb_row_q[128*k+TBL_H_PORT_LSB+:2];
          wb_tag  = wb_row_q[128*k+TBL_H_TAG_LSB+:8];
          wb_slot = wb_row_q[128*k+TBL_H_ADDR_LSB+4+:3];
          if (wb_keep_q[k] && wb_banks_q[4*k+q] && (wb_port == p[1:0])) begin
            wb_bank_tag[8*(4*p+q)+:8] = wb_tag;
            wb_bank_rot[3*(4*p+q)+:3] = k[2:0] + 3'd1 - wb_slot;
          end
        end
      end
    end
  end

  // Build each bank row from the row slots and the open RAM row
  reg [511:0] wb_open_part_q[0:3];
  reg [8191:0] bank_data;
  reg [2:0] src;
  always @(*) begin
    src = 3'd0;
    for (k = 0; k < 16; k = k + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        src = {k[0], 2'd0} + j[2:0] + wb_bank_rot[3*k+:3];
        if (wb_bank_part[4*k+j]) bank_data[512*k+128*j+:128] = wb_open_part_q[wb_vc_q][128*j+:128];
        else bank_data[512*k+128*j+:128] = wb_row_q[128*src+:128];
      end
    end
  end

  // Keep the RAM row that a read answer left open at the end of the row. The row is built
  // again from the rotation of its own bank, so it does not wait for all 16 bank rows.
  wire [  2:0] save_rot = wb_bank_rot[3*wb_save_bank_q+:3];
  wire [  3:0] save_part = wb_bank_part[4*wb_save_bank_q+:4];
  reg  [511:0] save_data;
  reg  [  2:0] save_src;
  always @(*) begin
    save_src = 3'd0;
    for (j = 0; j < 4; j = j + 1) begin
      save_src = {wb_save_bank_q[0], 2'd0} + j[2:0] + save_rot;
      if (save_part[j]) save_data[128*j+:128] = wb_open_part_q[wb_vc_q][128*j+:128];
      else save_data[128*j+:128] = wb_row_q[128*save_src+:128];
    end
  end

  always @(posedge clk) begin
    if (wb_save_q) wb_open_part_q[wb_vc_q] <= save_data;
  end

  assign sg_bank_valid = wb_valid_q;
  assign sg_bank_tag   = wb_bank_tag;
  assign sg_bank_data  = bank_data;

endmodule
