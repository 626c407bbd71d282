// Outbound bridge response parse

module tbl_axi_out_rsp_parse #(
    parameter integer ROW_W = 1433
) (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [ROW_W-1:0] row_head,
    input wire row_empty,
    output wire row_pop,
    input wire fr_full,
    output wire [1023:0] wb_row,
    output wire [1:0] wb_vc,
    output wire [15:0] wb_valid,
    output wire [7:0] wb_keep,
    output wire [31:0] wb_banks,
    output wire [3:0] wb_c_banks,
    output wire [1:0] wb_c_port,
    output wire [7:0] wb_c_tag,
    output wire [2:0] wb_c_rot,
    output wire [3:0] wb_c_slot,
    output wire wb_save,
    output wire [3:0] wb_save_bank,
    output wire [7:0] cp_rd,
    output wire [7:0] cp_wr,
    output wire [15:0] cp_port,
    output wire [319:0] cp_tag,
    output wire [15:0] cp_resp,
    output wire [7:0] fl_valid,
    output wire [7:0] fl_pool,
    output wire [39:0] fl_total
);

  // Keep the shared definitions whole, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OPEN_W = TBL_OB_OPEN_W;
  localparam integer SLOT_PRE_W = TBL_OB_SLOT_PRE_W;
  localparam integer PRE_W = TBL_OB_PRE_W;

  wire [1023:0] hd_row = row_head[1023:0];
  wire [3:0] hd_end = row_head[1027:1024];
  wire [2:0] hd_first = row_head[1030:1028];
  wire [1:0] hd_vc = row_head[1032:1031];
  wire [PRE_W-1:0] hd_pre = row_head[ROW_W-1-:PRE_W];

  reg [7:0] ps_head_chain[0:7];
  reg [OPEN_W-1:0] ps_head_open[0:7];
  reg [7:0] ps_head_ends;
  reg [3:0] ps_head_banks[0:7];
  reg [7:0] ps_head_read_data;
  reg [1:0] ps_head_op[0:7];
  reg [4:0] ps_head_len[0:7];
  reg [1:0] ps_head_port[0:7];
  reg [9:0] ps_head_tag[0:7];
  reg [1:0] ps_head_resp[0:7];
  reg ps_head_pool[0:7];
  reg ps_head_cut_valid[0:7];
  reg [2:0] ps_head_cut_pos[0:7];
  integer k;
  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      {ps_head_chain[k], ps_head_open[k], ps_head_ends[k], ps_head_banks[k], ps_head_read_data[k], ps_head_cut_valid[k],
       ps_head_cut_pos[k]} = hd_pre[SLOT_PRE_W*k+:SLOT_PRE_W];
      ps_head_op[k] = hd_row[128*k+TBL_H_OP_LSB+:TBL_H_OP_W];
      ps_head_len[k] = hd_row[128*k+TBL_H_LEN_LSB+:TBL_MSG_LEN_W];
      ps_head_port[k] = hd_row[128*k+TBL_H_PORT_LSB+:2];
      ps_head_tag[k] = hd_row[128*k+TBL_H_TAG_LSB+:TBL_H_TAG_W];
      ps_head_resp[k] = hd_row[128*k+TBL_H_RESP_LSB+:2];
      ps_head_pool[k] = hd_row[128*k+TBL_H_POOL];
    end
  end

  // Per-VC open message
  reg [4:0] ps_open_rem_q[0:3];
  reg ps_open_read_q[0:3];
  reg ps_open_write_q[0:3];
  reg [1:0] ps_open_port_q[0:3];
  reg [9:0] ps_open_tag_q[0:3];
  reg [1:0] ps_open_resp_q[0:3];
  reg ps_open_pool_q[0:3];
  reg [4:0] ps_open_total_q[0:3];
  reg [3:0] ps_open_slot_q[0:3];

  reg ps_mid_q;
  reg [2:0] ps_pos_q;

  // Continue the open message from the first slot
  wire [2:0] pos = ps_mid_q ? ps_pos_q : hd_first;
  wire [4:0] c_rem = ps_open_rem_q[hd_vc];
  wire c_on = (c_rem != 5'd0);
  wire [3:0] c_room = hd_end - {1'b0, pos};
  wire [4:0] c_take = (c_rem < {1'b0, c_room}) ? c_rem : {1'b0, c_room};
  wire [3:0] c_end = {1'b0, pos} + c_take[3:0];
  wire c_msg_end = c_on && (c_take == c_rem);
  wire c_rd_data = c_on && ps_open_read_q[hd_vc];
  wire [1:0] c_port = ps_open_port_q[hd_vc];
  wire [3:0] c_slot = ps_open_slot_q[hd_vc];
  wire [4:0] c_slot_end = {1'b0, c_slot} + c_take;
  wire [4:0] c_hi_slot = c_slot_end - 5'd1;
  reg [3:0] c_banks;
  integer q;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      c_banks[q] = c_rd_data && (q[1:0] >= c_slot[3:2]) && ({q[2:0], 2'd0} <= c_hi_slot);
    end
  end

  // Follow the message starts after it
  wire [3:0] h_start = c_on ? c_end : {1'b0, pos};
  wire h_any = (h_start < hd_end);
  wire [7:0] hdr = h_any ? ps_head_chain[h_start[2:0]] : 8'd0;
  wire lh_ends_open;
  wire [4:0] lh_rem;
  wire [3:0] lh_slot_end;
  wire lh_rd;
  wire lh_wr;
  wire [1:0] lh_port;
  wire [9:0] lh_tag;
  wire [1:0] lh_resp;
  wire lh_pool;
  wire [4:0] lh_total;
  assign {lh_ends_open, lh_rem, lh_slot_end, lh_rd, lh_wr, lh_port, lh_tag, lh_resp, lh_pool,
          lh_total} = ps_head_open[h_start[2:0]];

  // Stop before the first start that writes a bank already written in this pass, by an earlier
  // start of the chain or by the open message
  wire h_cut_valid = ps_head_cut_valid[h_start[2:0]];
  wire [2:0] h_cut_pos = ps_head_cut_pos[h_start[2:0]];
  reg [7:0] bad;
  reg [7:0] keep;
  reg seen_bad;
  always @(*) begin
    seen_bad = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      bad[k] = hdr[k] && ((h_cut_valid && (h_cut_pos == k[2:0])) ||
          (c_rd_data && ps_head_read_data[k] && (ps_head_port[k] == c_port) && ((ps_head_banks[k] & c_banks) != 4'd0)));
      seen_bad = seen_bad || bad[k];
      keep[k] = hdr[k] && !seen_bad;
    end
  end
  wire pass_done = (bad == 8'd0);
  reg [2:0] cut_pos;
  always @(*) begin
    cut_pos = 3'd0;
    for (k = 7; k >= 0; k = k - 1) begin
      if (bad[k]) cut_pos = k[2:0];
    end
  end

  wire step_go = !row_empty && !lc_flush && !fr_full;
  assign row_pop = step_go && pass_done;

  // Completions and frees, one lane per slot; the open message uses the lane of its first slot
  reg [ 7:0] ln_valid;
  reg [ 7:0] ln_rd;
  reg [ 7:0] ln_wr;
  reg [15:0] ln_port;
  reg [79:0] ln_tag;
  reg [15:0] ln_resp;
  reg [ 7:0] ln_pool;
  reg [39:0] ln_total;
  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      if (c_msg_end && (pos == k[2:0])) begin
        ln_valid[k] = 1'b1;
        ln_rd[k] = ps_open_read_q[hd_vc];
        ln_wr[k] = ps_open_write_q[hd_vc];
        ln_port[2*k+:2] = c_port;
        ln_tag[10*k+:10] = ps_open_tag_q[hd_vc];
        ln_resp[2*k+:2] = ps_open_resp_q[hd_vc];
        ln_pool[k] = ps_open_pool_q[hd_vc];
        ln_total[5*k+:5] = ps_open_total_q[hd_vc];
      end else begin
        ln_valid[k] = keep[k] && ps_head_ends[k];
        ln_rd[k] = (ps_head_op[k] == TBL_OP_RD_RSP);
        ln_wr[k] = (ps_head_op[k] == TBL_OP_WR_RSP);
        ln_port[2*k+:2] = ps_head_port[k];
        ln_tag[10*k+:10] = ps_head_tag[k];
        ln_resp[2*k+:2] = ps_head_resp[k];
        ln_pool[k] = ps_head_pool[k];
        ln_total[5*k+:5] = ps_head_len[k] + 5'd1;
      end
    end
  end

  // Find the banks written in this pass; their writers are worked out in the next stage
  reg [15:0] ps_bank_valid;
  integer p;
  always @(*) begin
    for (p = 0; p < 4; p = p + 1) begin
      for (q = 0; q < 4; q = q + 1) begin
        ps_bank_valid[4*p+q] = c_banks[q] && (c_port == p[1:0]);
        for (k = 0; k < 8; k = k + 1) begin
          if (keep[k] && ps_head_banks[k][q] && (ps_head_port[k] == p[1:0]))
            ps_bank_valid[4*p+q] = 1'b1;
        end
      end
    end
  end

  // Work out the open message the VC is left with
  wire lh_open = h_any && pass_done && lh_ends_open;
  wire open_rd = lh_open ? lh_rd : (c_on && !c_msg_end && ps_open_read_q[hd_vc]);
  wire [1:0] open_port = lh_open ? lh_port : c_port;
  wire [1:0] open_bank = lh_open ? lh_slot_end[3:2] : c_slot_end[3:2];

  integer v;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_mid_q <= 1'b0;
      ps_pos_q <= 3'd0;
      for (v = 0; v < 4; v = v + 1) begin
        ps_open_rem_q[v]   <= 5'd0;
        ps_open_read_q[v]  <= 1'b0;
        ps_open_write_q[v] <= 1'b0;
        ps_open_port_q[v]  <= 2'd0;
        ps_open_tag_q[v]   <= 10'd0;
        ps_open_resp_q[v]  <= 2'd0;
        ps_open_pool_q[v]  <= 1'b0;
        ps_open_total_q[v] <= 5'd0;
        ps_open_slot_q[v]  <= 4'd0;
      end
    end else if (lc_flush) begin
      ps_mid_q <= 1'b0;
      for (v = 0; v < 4; v = v + 1) ps_open_rem_q[v] <= 5'd0;
    end else if (step_go) begin
      ps_mid_q <= !pass_done;
      ps_pos_q <= cut_pos;
      if (!pass_done) begin
        ps_open_rem_q[hd_vc] <= 5'd0;
      end else if (lh_open) begin
        ps_open_rem_q[hd_vc]   <= lh_rem;
        ps_open_slot_q[hd_vc]  <= lh_slot_end;
        ps_open_read_q[hd_vc]  <= lh_rd;
        ps_open_write_q[hd_vc] <= lh_wr;
        ps_open_port_q[hd_vc]  <= lh_port;
        ps_open_tag_q[hd_vc]   <= lh_tag;
        ps_open_resp_q[hd_vc]  <= lh_resp;
        ps_open_pool_q[hd_vc]  <= lh_pool;
        ps_open_total_q[hd_vc] <= lh_total;
      end else if (h_any) begin
        ps_open_rem_q[hd_vc] <= 5'd0;
      end else begin
        ps_open_rem_q[hd_vc]  <= c_rem - c_take;
        ps_open_slot_q[hd_vc] <= c_slot_end[3:0];
      end
    end
  end


  // Register the pass for the bank write and free stages
  reg [1023:0] wb_row_q;
  reg [1:0] wb_vc_q;
  reg [15:0] wb_valid_q;
  reg [7:0] wb_keep_q;
  reg [31:0] wb_banks_q;
  reg [3:0] wb_c_banks_q;
  reg [1:0] wb_c_port_q;
  reg [7:0] wb_c_tag_q;
  reg [2:0] wb_c_rot_q;
  reg [3:0] wb_c_slot_q;
  reg wb_save_q;
  reg [3:0] wb_save_bank_q;
  reg [7:0] cp_rd_q;
  reg [7:0] cp_wr_q;
  reg [15:0] cp_port_q;
  reg [79:0] cp_tag_q[0:3];
  reg [15:0] cp_resp_q;
  reg [7:0] fl_valid_q;
  reg [7:0] fl_pool_q;
  reg [39:0] fl_total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_vc_q <= 2'd0;
      wb_valid_q <= 16'd0;
      wb_save_q <= 1'b0;
      cp_rd_q <= 8'd0;
      cp_wr_q <= 8'd0;
      fl_valid_q <= 8'd0;
    end else begin
      wb_vc_q <= hd_vc;
      wb_valid_q <= step_go ? ps_bank_valid : 16'd0;
      wb_save_q <= step_go && pass_done && open_rd;
      cp_rd_q <= step_go ? (ln_valid & ln_rd) : 8'd0;
      cp_wr_q <= step_go ? (ln_valid & ln_wr) : 8'd0;
      fl_valid_q <= step_go ? ln_valid : 8'd0;
    end
  end

  always @(posedge clk) begin
    wb_row_q  <= hd_row;
    wb_keep_q <= keep;
    for (k = 0; k < 8; k = k + 1) wb_banks_q[4*k+:4] <= ps_head_banks[k];
    wb_c_banks_q <= c_banks;
    wb_c_port_q <= c_port;
    wb_c_tag_q <= ps_open_tag_q[hd_vc][7:0];
    wb_c_rot_q <= pos - c_slot[2:0];
    wb_c_slot_q <= c_slot;
    wb_save_bank_q <= {open_port, open_bank};
    cp_port_q <= ln_port;
    // Keep a copy of the lane tags per port, each taking only its own port's lanes, so the
    // four trackers' wide tag decodes do not share one set of flops
    for (p = 0; p < 4; p = p + 1) begin
      for (k = 0; k < 8; k = k + 1) begin
        if (ln_port[2*k+:2] == p[1:0]) cp_tag_q[p][10*k+:10] <= ln_tag[10*k+:10];
      end
    end
    cp_resp_q  <= ln_resp;
    fl_pool_q  <= ln_pool;
    fl_total_q <= ln_total;
  end
  assign wb_row = wb_row_q;
  assign wb_vc = wb_vc_q;
  assign wb_valid = wb_valid_q;
  assign wb_keep = wb_keep_q;
  assign wb_banks = wb_banks_q;
  assign wb_c_banks = wb_c_banks_q;
  assign wb_c_port = wb_c_port_q;
  assign wb_c_tag = wb_c_tag_q;
  assign wb_c_rot = wb_c_rot_q;
  assign wb_c_slot = wb_c_slot_q;
  assign wb_save = wb_save_q;
  assign wb_save_bank = wb_save_bank_q;
  assign cp_rd = cp_rd_q;
  assign cp_wr = cp_wr_q;
  assign cp_port = cp_port_q;
  assign cp_tag = {cp_tag_q[3], cp_tag_q[2], cp_tag_q[1], cp_tag_q[0]};
  assign cp_resp = cp_resp_q;
  assign fl_valid = fl_valid_q;
  assign fl_pool = fl_pool_q;
  assign fl_total = fl_total_q;

endmodule
