# Kapuas-BBP top-level constraints (times in ps, loads in fF)

set core_period 2500
set sample_period 31250

# Clocks
create_clock -name clk_core -period $core_period [get_ports clk_core]
create_clock -name clk_sample -period $sample_period [get_ports clk_sample]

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

# Reset ports
set_input_delay -max [expr {0.40 * $core_period}] -clock clk_core [get_ports rst_core_n]
set_input_delay -min [expr {0.05 * $core_period}] -clock clk_core [get_ports rst_core_n]
set_input_delay -max [expr {0.40 * $sample_period}] -clock clk_sample [get_ports rst_sample_n]
set_input_delay -min [expr {0.02 * $sample_period}] -clock clk_sample [get_ports rst_sample_n]

# Both reset inputs go only to the asynchronous clears of a kap_sync_rst pair,
# which releases the domain two clocks later on its own clock. Their timing at
# the port therefore never matters.
set_false_path -from [get_ports {rst_core_n rst_sample_n}]

# Sample FIFO crossing
#
# Only the sample FIFO (kap_async_fifo in kap_sp) and its synchronizers carry
# signals between clk_sample and clk_core. The two clocks come from unrelated
# sources, so we bound each crossing path to one core period of data path
# instead of a clock relation. That keeps the Gray code and the stored word
# from skewing by more than one read clock at the synchronizer inputs.
# -ignore_clock_latency is the form of -datapath_only that the timers here
# accept.
set sample_fifo u_sp/u_fifo

set gray_into_core [get_cells [list \
    $sample_fifo.u_wr_gray_sync.g_bit*.u_sync.chain\[0\]* \
    $sample_fifo.u_wr_up_sync.chain\[0\]*]]
set gray_into_sample [get_cells [list \
    $sample_fifo.u_rd_gray_sync.g_bit*.u_sync.chain\[0\]* \
    $sample_fifo.u_rd_ack_sync.chain\[0\]*]]
set fifo_words [get_cells $sample_fifo.mem*]

# Write pointer and write-side handshake into the first read-side flops
set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks clk_sample] -to $gray_into_core

# Read pointer and read-side acknowledge into the first write-side flops
set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks clk_core] -to $gray_into_sample

# A stored word is read only after the pointer that covers it has passed the
# three read-side stages, so it has been stable for at least two core periods.
set_max_delay -ignore_clock_latency $core_period \
    -from $fifo_words -to [get_clocks clk_core]

# Hold between the clocks has no meaning, because the synchronizers and the
# pointer protocol take any arrival time.
set_false_path -hold -from [get_clocks clk_sample] -to [get_clocks clk_core]
set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_sample]

# Reset crossings
#
# The synchronized core reset clears two sample-side kap_sync_rst pairs (the
# link reset in kap_sp and the write-side reset of the FIFO). Each pair asserts
# at once and releases on clk_sample, so recovery and removal against clk_core
# are not checked at their clear pins.
set sample_reset_syncs [get_cells [list \
    u_sp/u_core_rst_sync.stage* \
    $sample_fifo.u_wr_rst.stage*]]
set_false_path -from [get_clocks clk_core] -to $sample_reset_syncs

# No set_clock_groups: every path between the two clocks is one of those above,
# and a clock group would hide a new crossing that someone adds without a
# synchronizer.

# Port environment
set_input_transition 20 [all_inputs -no_clocks]
set_load 2 [all_outputs]
