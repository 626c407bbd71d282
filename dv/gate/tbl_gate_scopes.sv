// Testbench scopes of a netlist

// The top-level testbenches read monitors and nets inside the RTL's link and
// outbound bridge, which a flat netlist does not keep. These modules are bound
// into the netlist in their place so that the testbenches compile. Their nets
// are unknown and their counters stay at zero, so a test that measures through
// them fails its own checks, and only tests that check nothing taken from them
// are run on the netlist.

module tbl_gate_slot_mon;
  longint unsigned flits = 0;
  longint unsigned slots_msg = 0;
  longint unsigned slots_no_msg = 0;
  longint unsigned slots_credit = 0;
  longint unsigned slots_replay_full = 0;
  longint unsigned slots_replayed = 0;
  longint unsigned slots_control = 0;
  longint unsigned slots_no_msg_pending = 0;
  longint unsigned peak_shared = 0;
  longint unsigned peak_vc[8] = '{default: 0};
  longint unsigned vc_occ[8] = '{default: 0};
  longint unsigned freed[8][2] = '{default: '{default: 0}};
  longint unsigned returned[8][2] = '{default: '{default: 0}};
  logic lc_up = 1'bx;
  logic lc_flush = 1'bx;
  logic cm_draw_valid = 1'bx;
  logic [2:0] cm_draw_type = 3'bx;
endmodule

module tbl_gate_rxbuf_chk;
  logic lc_flush = 1'bx;
  logic [1:0] cn_req_valid = 2'bx;
  logic [1:0] cn_req_ready = 2'bx;
endmodule

module tbl_gate_rxbuf_wq;
  logic [3:0] wq_rd_q = 4'bx;
  logic [4:0] wq_cnt_q = 5'bx;
  logic [2:0] wq_vc_q[16] = '{default: 3'bx};
endmodule

module tbl_gate_rxbuf_list;
  logic rb_ram_nz_q[8] = '{default: 1'bx};
endmodule

module tbl_gate_rxbuf;
  logic [5:0] cn_req_vc = 6'bx;
  tbl_gate_rxbuf_chk u_chk ();
  tbl_gate_rxbuf_wq u_wq ();
  tbl_gate_rxbuf_list u_list ();
endmodule

module tbl_gate_link;
  logic cr_credit_due = 1'bx;
  logic rp_replay_active = 1'bx;
  tbl_gate_slot_mon u_slot_mon ();
  tbl_gate_rxbuf u_rxbuf ();
endmodule

module tbl_gate_axi_out_chk;
  logic [3:0] ob_src_valid = 4'bx;
  logic [3:0] ob_src_ready = 4'bx;
endmodule

module tbl_gate_axi_out_port;
  logic rt_alloc_valid = 1'bx;
  logic pc_last = 1'bx;
  logic wt_alloc_valid = 1'bx;
  logic wp_last = 1'bx;
endmodule

module tbl_gate_axi_out;
  tbl_gate_axi_out_chk u_chk ();
  for (genvar p = 0; p < 4; p++) begin : g_port
    tbl_gate_axi_out_port u_port ();
  end
endmodule
