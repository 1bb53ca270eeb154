# Times in ps and loads in fF, as in the ASAP7 libraries. Read after
# syn/cbtm.sdc for a unit timed alone.

# INPUTS FROM THE PARENT
# A unit below the top level takes its inputs from flops of the unit around
# it, not from another block, so each input is driven by a flop's output at
# the clock edge instead of arriving 40% into the period.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 0 -clock clk $data_inputs
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -pin QN -from_pin CLK $data_inputs
