# Kapuas-BBP top-level constraints (times in ps, loads in fF)

set core_period 2500
set sample_period 31250

# Clocks
create_clock -name clk_core -period $core_period [get_ports clk_core]
create_clock -name clk_sample -period $sample_period [get_ports clk_sample]

# The two clocks share no path that we time. The only crossings are the
# Gray-coded pointers of the sample FIFO, its storage words (stable before the
# pointer that covers them arrives) and the reset and level synchronizers.
set_clock_groups -asynchronous \
    -group [get_clocks clk_core] \
    -group [get_clocks clk_sample]

set_clock_uncertainty -setup 100 [get_clocks clk_core]
set_clock_uncertainty -hold 20 [get_clocks clk_core]
set_clock_uncertainty -setup 200 [get_clocks clk_sample]
set_clock_uncertainty -hold 20 [get_clocks clk_sample]

# Port groups
set core_inputs [get_ports -filter "direction == input" {s_axil_* m_axis_*}]
set core_outputs [get_ports -filter "direction == output" {s_axil_* m_axis_* irq}]
set sample_inputs [get_ports {sample_valid sample_i sample_q}]

# AXI4-Lite and stream ports
set_input_delay -max [expr {0.40 * $core_period}] -clock clk_core $core_inputs
set_input_delay -min [expr {0.05 * $core_period}] -clock clk_core $core_inputs
set_output_delay -max [expr {0.40 * $core_period}] -clock clk_core $core_outputs
set_output_delay -min [expr {-0.02 * $core_period}] -clock clk_core $core_outputs

# Sample port
set_input_delay -max [expr {0.40 * $sample_period}] -clock clk_sample $sample_inputs
set_input_delay -min [expr {0.02 * $sample_period}] -clock clk_sample $sample_inputs

# Both reset inputs go only to the asynchronous clears of a kap_sync_rst pair,
# which releases the domain two clocks later on its own clock. Their timing at
# the port therefore never matters.
set_false_path -from [get_ports {rst_core_n rst_sample_n}]

# Port environment
set_input_transition 20 [all_inputs -no_clocks]
set_load 2 [all_outputs]
