// Inbound bridge slot steering

module tbl_axi_in_steer (
    input wire pr_run,
    input wire [2:0] pr_fst,
    input wire [1:0] pr_slot,
    input wire [4:0] pr_dpos,
    input wire pr_wr,
    input wire [3:0] pr_spos,
    input wire [4:0] pr_len,
    input wire pr_strb_idx,
    input wire [7:0] pa_below,
    input wire [1:0] pa_cs,
    input wire pa_cs_any,
    input wire pa_h1,
    input wire [5:0] pa_p1,
    input wire pa_take1,
    input wire pa_m1,
    input wire [1:0] pa_s1,
    input wire [1:0] pa_nstrb1,
    input wire [3:0] pa_spos1,
    input wire [4:0] pa_limit1,
    input wire pa_write1,
    input wire pa_partial1,
    input wire pa_h2,
    input wire [5:0] pa_p2,
    input wire pa_take2,
    input wire pa_new2,
    input wire [1:0] pa_s2,
    input wire [1:0] pa_nstrb2,
    input wire [3:0] pa_spos2,
    input wire [4:0] pa_limit2,
    input wire pa_write2,
    input wire pa_partial2,
    output reg [7:0] st_data_old,
    output reg [7:0] st_data_new,
    output reg [31:0] st_pos,
    output reg [15:0] st_tgt,
    output wire [1:0] st_ln_valid,
    output reg st_ln_new,
    output reg [1:0] st_ln_slot,
    output wire [5:0] st_ln_idx,
    output wire [9:0] st_ln_base,
    output wire [9:0] st_ln_limit
);

  reg [5:0] kk;
  reg [5:0] off;
  reg [4:0] dp;
  reg new_tgt;
  reg range;
  reg take;
  integer k;
  always @* begin
    st_data_old = 8'd0;
    st_data_new = 8'd0;
    st_pos = 32'd0;
    st_tgt = 16'd0;
    for (k = 0; k < 8; k = k + 1) begin
      st_tgt[2*k+:2] = pr_slot;
      kk = k[5:0];
      dp = 5'd0;
      new_tgt = 1'b0;
      off = 6'd0;
      take = 1'b0;

      // Work out the position from the header positions alone, and gate only the data bits
      // with the slots taken. The image reads a position only under its data bit.
      range = pr_run && (kk >= {3'd0, pr_fst}) && pa_below[k];
      if (!pa_h1 || (kk < pa_p1)) begin
        // Place the message in progress
        off = kk - {3'd0, pr_fst};
        if (off >= {4'd0, pa_cs}) begin
          dp = pr_dpos + off[4:0] - {3'd0, pa_cs};
          if (!dp[4] && pr_wr) st_data_old[k] = range;
        end
      end else if (!pa_h2 || (kk < pa_p2)) begin
        // Place the first header's message
        off = kk - pa_p1;
        new_tgt = !pa_m1;
        st_tgt[2*k+:2] = pa_s1;
        if (off > {4'd0, pa_nstrb1}) begin
          dp   = {1'b0, pa_spos1} + off[4:0] - 5'd1 - {3'd0, pa_nstrb1};
          take = !dp[4] && pa_write1 && range;
        end
      end else begin
        // Place the second header's message
        off = kk - pa_p2;
        new_tgt = pa_new2;
        st_tgt[2*k+:2] = pa_s2;
        if (off > {4'd0, pa_nstrb2}) begin
          dp   = {1'b0, pa_spos2} + off[4:0] - 5'd1 - {3'd0, pa_nstrb2};
          take = !dp[4] && pa_write2 && range;
        end
      end
      if (take && new_tgt) st_data_new[k] = 1'b1;
      if (take && !new_tgt) st_data_old[k] = 1'b1;
      st_pos[4*k+:4] = dp[3:0];
    end
  end

  // Pick the strobe slots of the row
  reg [5:0] ls;
  reg [1:0] ln_n;
  reg [1:0] ln_first;
  reg [3:0] ln_spos;
  reg [4:0] ln_limit;
  wire [4:0] pr_limit = {1'b0, pr_spos} + pr_len;
  always @* begin
    st_ln_new = 1'b0;
    st_ln_slot = pr_slot;
    ls = 6'd0;
    ln_n = 2'd0;
    ln_first = 2'd0;
    ln_spos = pr_spos;
    ln_limit = pr_limit;
    if (pa_cs_any && pr_wr) begin
      ls = {3'd0, pr_fst};
      ln_n = pa_cs;
      ln_first = {1'b0, pr_strb_idx};
    end else if (pa_take1 && pa_partial1) begin
      ls = pa_p1 + 6'd1;
      ln_n = pa_nstrb1;
      st_ln_new = 1'b1;
      st_ln_slot = pa_s1;
      ln_spos = pa_spos1;
      ln_limit = pa_limit1;
    end else if (pa_take2 && pa_partial2) begin
      ls = pa_p2 + 6'd1;
      ln_n = pa_nstrb2;
      st_ln_new = 1'b1;
      st_ln_slot = pa_s2;
      ln_spos = pa_spos2;
      ln_limit = pa_limit2;
    end
  end

  // Place up to two strobe slots
  wire [5:0] ln_idx0 = ls;
  wire [5:0] ln_idx1 = ls + 6'd1;
  assign st_ln_valid[0] = (ln_n != 2'd0) && (ln_idx0 < 6'd8) && pa_below[ln_idx0[2:0]];
  assign st_ln_valid[1] = (ln_n > 2'd1) && (ln_idx1 < 6'd8) && pa_below[ln_idx1[2:0]];
  assign st_ln_idx = {ln_idx1[2:0], ln_idx0[2:0]};
  assign st_ln_base[4:0] = {1'b0, ln_spos} + ((ln_first != 2'd0) ? 5'd8 : 5'd0);
  assign st_ln_base[9:5] = {1'b0, ln_spos} + (((ln_first + 2'd1) != 2'd0) ? 5'd8 : 5'd0);
  assign st_ln_limit[4:0] = ln_limit;
  assign st_ln_limit[9:5] = ln_limit;

endmodule
