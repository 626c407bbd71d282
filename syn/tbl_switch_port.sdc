# Tablas-SUL switch port constraints

# Clock at 450 MHz, times in ps
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# The switch fabric on the stream ports and the PCS and APB sides each spend
# at most 30% of the period before an input and after an output. No port
# changes earlier than 50 ps after the clock edge, in either direction.
set port_max [expr {0.30 * $clk_period}]
set port_min 50
set inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock clk $inputs
set_input_delay -min $port_min -clock clk $inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min [expr {-$port_min}] -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# Reset
# rst_n is asserted asynchronously but released by the integrating chip's
# reset synchronizer on clk. It keeps the port budget above, so its release
# is timed as recovery and removal at every flop, and no exception is set.
