// Known-value check of one output

module tbl_gate_known #(
    parameter string NAME  = "",
    parameter int    WIDTH = 1
) (
    input logic             clk,
    input logic             enable,
    input logic [WIDTH-1:0] value
);

  int samples = 0;
  int unknown = 0;
  longint first_time = -1;

  // Sample between rising edges, where every output has settled
  always @(negedge clk) begin
    if (enable === 1'b1) begin
      samples++;
      if ($isunknown(value)) begin
        if (unknown == 0) begin
          first_time = $time;
          $error("%s is %b at time %0t", NAME, value, $time);
        end
        unknown++;
      end
    end
  end
endmodule
