# Clock pin of a row store

# Put the clock pin at the middle of the bottom edge, next to the macros that
# the row's fence holds there. Each macro's clock latency is then an input's
# hold requirement and a loss on the output budget, so the tree must stay short.
set die [[ord::get_db_block] getDieArea]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / [[ord::get_db_block] getDbUnitsPerMicron]}]
set_io_pin_constraint -pin_names clk \
  -region bottom:[format %.1f [expr {$middle - 4}]]-[format %.1f [expr {$middle + 4}]]
