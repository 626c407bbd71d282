// Inbound bridge weighted read pick

module tbl_axi_in_rdarb (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire [15:0] ls_offer,
    input wire [15:0] ls_backlog,
    input wire [127:0] ls_weight,
    input wire [3:0] cl_ok,
    output wire wn_valid,
    output wire [3:0] wn_list,
    output wire [15:0] wn_hot,
    input wire wn_take,
    input wire [4:0] wn_cost
);

  localparam integer NLIST = 16;
  localparam integer DEF_W = 13;

  // Keep a deficit in response slots for each list, apart per class
  reg signed [DEF_W-1:0] df_q[0:NLIST-1];
  reg [1:0] df_ptr_q[0:3];
  reg [1:0] cl_ptr_q;
  reg wn_valid_q;
  reg [3:0] wn_list_q;
  reg [NLIST-1:0] wn_hot_q;

  // Find the candidates of each class
  reg [NLIST-1:0] df_pos;
  reg [NLIST-1:0] pk_cand;
  reg [3:0] cl_any;
  reg [3:0] cl_refill;
  reg [7:0] cl_port;
  reg [DEF_W-1:0] df_quantum[0:NLIST-1];
  reg [7:0] df_weight;
  reg [1:0] pk_try;
  integer l;
  integer c;
  integer p;
  always @* begin
    for (l = 0; l < NLIST; l = l + 1) begin
      df_pos[l]  = !df_q[l][DEF_W-1] && (df_q[l] != {DEF_W{1'b0}});
      pk_cand[l] = ls_offer[l] && df_pos[l] && cl_ok[l%4];
      df_weight  = ls_weight[8*l+:8];
      if (df_weight == 8'd0) df_weight = 8'd1;
      // Give each weight unit one 256-byte read per round
      df_quantum[l] = {1'b0, df_weight, 4'd0};
    end

    // Stay on a port while its deficit lasts, then move on in turn
    for (c = 0; c < 4; c = c + 1) begin
      cl_any[c] = 1'b0;
      cl_refill[c] = 1'b0;
      cl_port[2*c+:2] = df_ptr_q[c];
      for (p = 3; p >= 0; p = p - 1) begin
        pk_try = df_ptr_q[c] + p[1:0];
        if (pk_cand[4*pk_try+c]) begin
          cl_any[c] = 1'b1;
          cl_port[2*c+:2] = pk_try;
        end
        if (ls_backlog[4*p+c]) cl_refill[c] = 1'b1;
      end
      for (p = 0; p < 4; p = p + 1) begin
        if (ls_backlog[4*p+c] && df_pos[4*p+c]) cl_refill[c] = 1'b0;
      end
    end
  end

  // Take classes in turn
  reg pk_any;
  reg [1:0] pk_class;
  integer t;
  always @* begin
    pk_any   = 1'b0;
    pk_class = cl_ptr_q;
    for (t = 3; t >= 0; t = t - 1) begin
      if (cl_any[cl_ptr_q+t[1:0]]) begin
        pk_any   = 1'b1;
        pk_class = cl_ptr_q + t[1:0];
      end
    end
  end

  wire [1:0] pk_port = cl_port[2*pk_class+:2];

  // Top up a class whose backlogged lists are all spent, ahead of the take's charge. A
  // deficit above one quantum can only follow a lowered weight, and it is cut to the new
  // quantum so that the list does not keep its turn on credit of the old weight.
  reg [DEF_W-1:0] df_kept[0:NLIST-1];
  reg [NLIST-1:0] df_over;
  integer k;
  always @* begin
    for (k = 0; k < NLIST; k = k + 1) begin
      df_over[k] = !df_q[k][DEF_W-1] && (df_q[k] > df_quantum[k]);
      if (df_over[k]) df_kept[k] = df_quantum[k];
      else df_kept[k] = df_q[k] + (cl_refill[k%4] ? df_quantum[k] : {DEF_W{1'b0}});
    end
  end

  // Charge the take
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wn_valid_q <= 1'b0;
      wn_list_q  <= 4'd0;
      wn_hot_q   <= {NLIST{1'b0}};
      cl_ptr_q   <= 2'd0;
      for (k = 0; k < 4; k = k + 1) df_ptr_q[k] <= 2'd0;
      for (k = 0; k < NLIST; k = k + 1) df_q[k] <= {DEF_W{1'b0}};
    end else if (lc_flush) begin
      wn_valid_q <= 1'b0;
      wn_hot_q   <= {NLIST{1'b0}};
      for (k = 0; k < NLIST; k = k + 1) df_q[k] <= {DEF_W{1'b0}};
    end else begin
      wn_valid_q <= pk_any;
      wn_list_q  <= {pk_port, pk_class};
      for (k = 0; k < NLIST; k = k + 1) wn_hot_q[k] <= pk_any && ({pk_port, pk_class} == k[3:0]);
      if (pk_any) begin
        cl_ptr_q <= pk_class + 2'd1;
        df_ptr_q[pk_class] <= pk_port;
      end
      for (k = 0; k < NLIST; k = k + 1) begin
        if (!ls_backlog[k]) df_q[k] <= {DEF_W{1'b0}};
        else if (wn_take && wn_hot_q[k]) df_q[k] <= df_kept[k] - {{(DEF_W - 5) {1'b0}}, wn_cost};
        else df_q[k] <= df_kept[k];
      end
    end
  end

  assign wn_valid = wn_valid_q;
  assign wn_list  = wn_list_q;
  assign wn_hot   = wn_hot_q;

endmodule
