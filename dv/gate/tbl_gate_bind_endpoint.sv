// Testbench scopes of the endpoint netlist

bind tbl_endpoint tbl_gate_link u_link ();
bind tbl_endpoint tbl_gate_axi_out u_axi_out ();
