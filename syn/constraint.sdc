# One clock of 80 MHz. Port delays assume a registered neighbour on each side.
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 0.25 [get_clocks clk]

# Hold is checked on one clock edge, so the clock's jitter cancels, and after clock-tree
# synthesis the skew is in the propagated clock. The hold uncertainty only keeps a margin
# for extraction, and the full setup figure here would put a delay cell on nearly every
# direct flop-to-flop path.
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# The reset input of a unit keeps these delays too, because in ipk_top it comes from the
# reset synchronizer's flop on the same clock. make synth times its paths through logic
# to data pins and ports, with recovery and removal off. make reset-timing times its
# release at every clear and set pin of ipk_top and the cores on an estimated reset
# tree, and make pnr times each unit's own tree from its port against these delays.
set_input_delay  -clock clk -max 3.0 [all_inputs -no_clocks]
set_input_delay  -clock clk -min 0.5 [all_inputs -no_clocks]
set_output_delay -clock clk -max 3.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
