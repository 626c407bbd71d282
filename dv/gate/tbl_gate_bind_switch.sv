// Testbench scopes of the switch-port netlist

bind tbl_switch_port tbl_gate_link u_link ();
