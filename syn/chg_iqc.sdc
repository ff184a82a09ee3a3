# ============================================================================
# chg_iqc.sdc : I/Q corrector clock and port delays
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clock_port   clk
set clock_period 3125.0

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50.0 [get_clocks core_clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# The reset is asynchronous and leaves through the synchronizer, and its tree
# is only built at placement, so the reset pin carries no delay and no path.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]

set_input_delay  -max [expr {0.20 * $clock_period}] -clock core_clk $data_inputs
set_input_delay  -min [expr {0.02 * $clock_period}] -clock core_clk $data_inputs
set_output_delay -max [expr {0.20 * $clock_period}] -clock core_clk [all_outputs]
set_output_delay -min [expr {0.00 * $clock_period}] -clock core_clk [all_outputs]
set_false_path -from [get_ports rst_n]

set_load 2.0 [all_outputs]
