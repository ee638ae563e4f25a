# ============================================================================
# constraint.sdc
# Clock and port budgets for every ncv unit
# ============================================================================

current_design $::env(DESIGN_NAME)

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# ABC reads the period from the clk_period line below, so keep it in this form
set clk_name      core_clock
set clk_port_name clk_i
set clk_period    2500

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty -setup 50 [get_clocks $clk_name]
set_clock_uncertainty -hold  20 [get_clocks $clk_name]

# ----------------------------------------------------------------------------
# Port budgets (ps)
# ----------------------------------------------------------------------------

# Each side of a port gets 30 % of the cycle. The minimum input delay stands
# for the clock insertion delay and clock-to-q of the neighbouring unit, which
# launches from its own branch of the tree. The negative minimum output delay
# keeps every output stable for 50 ps after the edge, for the hold time of the
# receiving flop.
set in_max_delay  750
set in_min_delay  200
set out_max_delay 750
set out_min_delay -50

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $in_max_delay  -clock $clk_name $data_inputs
set_input_delay  -min $in_min_delay  -clock $clk_name $data_inputs
set_output_delay -max $out_max_delay -clock $clk_name [all_outputs]
set_output_delay -min $out_min_delay -clock $clk_name [all_outputs]

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
