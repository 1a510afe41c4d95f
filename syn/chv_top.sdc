# =============================================================================
# chv_top.sdc : timing constraints of chv_top
# =============================================================================

set clock_period 1876
set io_max       [expr {0.40 * $clock_period}]
set io_min       50

create_clock -name clk -period $clock_period [get_ports i_clk]

# =============================================================================
# Inputs and outputs
# =============================================================================

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n i_half_req}]]

set_input_delay  -clock clk -max $io_max $data_inputs
set_input_delay  -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The PMP answers in the same cycle. Its request leaves flip-flops and its
# answer is captured in a flip-flop, so the cycle is given to the PMP outside.
set_output_delay -clock clk -max [expr {0.70 * $clock_period}] [get_ports {o_pmp_valid o_pmp_addr* o_pmp_len* o_pmp_write}]
set_input_delay  -clock clk -max [expr {0.70 * $clock_period}] [get_ports i_pmp_allow]

# =============================================================================
# Exceptions
# =============================================================================

# The half-width request is asynchronous and enters through the synchronizer
set_false_path -from [get_ports i_half_req]

# Reset is not timed before placement, because it is unbuffered until then
set_false_path -from [get_ports i_rst_n]
