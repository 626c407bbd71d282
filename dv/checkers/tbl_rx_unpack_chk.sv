// Receive unpacker checker

module tbl_rx_unpack_chk (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic ru_valid,
    input logic ru_beat,
    input logic up_valid,
    input logic [7:0] up_slot_valid,
    input logic [23:0] up_slot_vc,
    input logic [7:0] up_slot_som,
    input logic [7:0] up_slot_eom,
    input logic up_abort,
    input logic ev_malformed,
    input logic up_carry_q,
    input logic [4:0] up_carry_left_q,
    input logic [1:0] up_carry_strb_q,
    input logic [2:0] up_carry_vc_q
);

  localparam logic [4:0] MAX_SLOTS = 5'd19;

  // Follow the message stream the unpacker emits
  logic open_q;
  logic [2:0] vc_q;
  logic [4:0] count_q;
  logic open_d;
  logic [2:0] vc_d;
  logic [4:0] count_d;
  logic stream_ok;

  // An abort takes back the message left open by the beats before
  always_comb begin
    open_d = open_q && !up_abort;
    vc_d = vc_q;
    count_d = count_q;
    stream_ok = 1'b1;
    for (int s = 0; s < 8; s++) begin
      if (up_slot_valid[s]) begin
        if (up_slot_som[s]) begin
          if (open_d) stream_ok = 1'b0;
          open_d = 1'b1;
          vc_d = up_slot_vc[3*s+:3];
          count_d = 5'd1;
        end else begin
          if (!open_d || up_slot_vc[3*s+:3] != vc_d) stream_ok = 1'b0;
          count_d = count_d + 5'd1;
        end
        if (count_d > MAX_SLOTS) stream_ok = 1'b0;
        if (up_slot_eom[s]) open_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      vc_q <= '0;
      count_q <= '0;
    end else if (lc_flush) begin
      open_q  <= 1'b0;
      count_q <= '0;
    end else if (up_valid) begin
      open_q <= open_d;
      vc_q <= vc_d;
      count_q <= count_d;
    end
  end

  a_valid_beat :
  assert property (@(posedge clk) disable iff (!rst_n) up_slot_valid != 8'd0 |-> up_valid);
  a_marks_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_valid |-> ((up_slot_som | up_slot_eom) & ~up_slot_valid) == 8'd0);
  a_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) up_valid |-> $past(ru_valid, 2));
  a_control_slot :
  assert property (@(posedge clk) disable iff (!rst_n) up_valid && !$past(
      ru_beat, 2
  ) |-> !up_slot_valid[0]);
  a_stream :
  assert property (@(posedge clk) disable iff (!rst_n) up_valid |-> stream_ok);
  a_abort_open :
  assert property (@(posedge clk) disable iff (!rst_n) up_abort |-> up_valid && open_q);
  a_malformed_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ev_malformed |-> up_valid);
  a_carry_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_carry_q |-> up_carry_left_q != 5'd0 && up_carry_left_q < MAX_SLOTS &&
      {3'd0, up_carry_strb_q} <= up_carry_left_q);
  a_carry_flush :
  assert property (@(posedge clk) disable iff (!rst_n) lc_flush |=> !up_carry_q);

endmodule

bind tbl_rx_unpack tbl_rx_unpack_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lc_flush       (lc_flush),
    .ru_valid       (ru_valid),
    .ru_beat        (ru_beat),
    .up_valid       (up_valid),
    .up_slot_valid  (up_slot_valid),
    .up_slot_vc     (up_slot_vc),
    .up_slot_som    (up_slot_som),
    .up_slot_eom    (up_slot_eom),
    .up_abort       (up_abort),
    .ev_malformed   (ev_malformed),
    .up_carry_q     (up_carry_q),
    .up_carry_left_q(up_carry_left_q),
    .up_carry_strb_q(up_carry_strb_q),
    .up_carry_vc_q  (up_carry_vc_q)
);
