# =============================================================================
# chv_top.sdc : timing constraints of chv_top
# =============================================================================

set clock_period 1876
set io_max       [expr {0.40 * $clock_period}]
set io_min       50
set pmp_max      [expr {0.70 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports i_clk]

# =============================================================================
# Inputs and outputs
# =============================================================================

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -clock clk -max $io_max $inputs
set_input_delay  -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The PMP answers in the same cycle. Its request leaves flip-flops and its
# answer is captured in a flip-flop, so the cycle is given to the PMP outside.
set_output_delay -clock clk -max $pmp_max [get_ports {o_pmp_valid o_pmp_addr* o_pmp_len* o_pmp_write}]
set_input_delay  -clock clk -max $pmp_max [get_ports i_pmp_allow]

# =============================================================================
# Exceptions
# =============================================================================

# The half-width request is asynchronous and enters through the synchronizer
set_false_path -from [get_ports i_half_req]

# The reset reaches every register and is buffered only at placement, so
# synthesis, whose script sets before_placement, takes its net as ideal. Its
# paths stay timed, so synthesis keeps them short.
if {[info exists ::before_placement]} {
  set_ideal_network [get_ports i_rst_n]
}
