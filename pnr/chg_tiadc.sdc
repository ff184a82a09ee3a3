# ============================================================================
# chg_tiadc.sdc : layout constraints at 320 MHz
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clock_port   clk
set clock_period 3125.0

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50.0 [get_clocks core_clk]
set_clock_uncertainty -hold  20.0 [get_clocks core_clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

set inputs  [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set outputs [all_outputs]

set_input_delay  -max [expr {0.20 * $clock_period}] -clock core_clk $inputs
set_input_delay  -min [expr {0.02 * $clock_period}] -clock core_clk $inputs
set_output_delay -max [expr {0.20 * $clock_period}] -clock core_clk $outputs
set_output_delay -min [expr {0.00 * $clock_period}] -clock core_clk $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# rst_n reaches only the asynchronous clear of the reset synchronizer, whose
# two flops release the core reset on a clock edge. Its assertion is
# asynchronous by design, so the port is left out of setup and hold. The core
# reset behind the synchronizer stays timed (recovery and removal).
set_false_path -from [get_ports rst_n]
