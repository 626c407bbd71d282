// Outbound bridge per-ID class table

module tbl_axi_out_idtab #(
    parameter integer CNT_W = 9
) (
    input wire clk,
    input wire rst_n,
    input wire [5:0] chk_id,
    input wire [1:0] chk_class,
    output wire chk_ok,
    input wire inc_valid,
    input wire [5:0] inc_id,
    input wire [1:0] inc_class,
    input wire dec_valid,
    input wire [5:0] dec_id
);

  localparam integer NUM_ID = 64;

  reg [CNT_W-1:0] cnt_q[0:NUM_ID-1];
  reg [1:0] class_q[0:NUM_ID-1];
  reg [NUM_ID-1:0] busy_q;

  reg inc_valid_q;
  reg [5:0] inc_id_q;
  reg [1:0] inc_class_q;
  reg dec_valid_q;
  reg [5:0] dec_id_q;

  // A burst may start when its ID is idle or on the same class. The table is updated a cycle
  // late to keep the counters off the request path, so the last start is checked as well.
  wire table_ok = !busy_q[chk_id] || (class_q[chk_id] == chk_class);
  wire pending_ok = !inc_valid_q || (inc_id_q != chk_id) || (inc_class_q == chk_class);
  assign chk_ok = table_ok && pending_ok;

  // Register the updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_q <= 1'b0;
      inc_id_q <= 6'd0;
      inc_class_q <= 2'd0;
      dec_valid_q <= 1'b0;
      dec_id_q <= 6'd0;
    end else begin
      inc_valid_q <= inc_valid;
      inc_id_q <= inc_id;
      inc_class_q <= inc_class;
      dec_valid_q <= dec_valid;
      dec_id_q <= dec_id;
    end
  end

  // Count outstanding bursts per ID
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {NUM_ID{1'b0}};
      for (i = 0; i < NUM_ID; i = i + 1) begin
        cnt_q[i]   <= {CNT_W{1'b0}};
        class_q[i] <= 2'd0;
      end
    end else begin
      for (i = 0; i < NUM_ID; i = i + 1) begin
        if ((inc_valid_q && inc_id_q == i[5:0]) && !(dec_valid_q && dec_id_q == i[5:0])) begin
          cnt_q[i]   <= cnt_q[i] + 1'b1;
          class_q[i] <= inc_class_q;
          busy_q[i]  <= 1'b1;
        end else if (!(inc_valid_q && inc_id_q == i[5:0]) && (dec_valid_q && dec_id_q == i[5:0])) begin
          cnt_q[i]  <= cnt_q[i] - 1'b1;
          busy_q[i] <= (cnt_q[i] != {{(CNT_W - 1) {1'b0}}, 1'b1});
        end
      end
    end
  end

endmodule
