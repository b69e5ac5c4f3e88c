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
# The sample FIFO (kap_async_fifo in kap_sp) and the two bundle crossings of
# kap_imf, with their synchronizers, are the only logic that carries signals
# between clk_sample and clk_core. The two clocks come from unrelated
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

# Interference mitigation crossings
#
# The configuration bundle (core to sample) and the status bundle (sample to
# core) cross in kap_imf_xfer by a four-phase handshake. A bundle's flops hold
# still from the request until the acknowledge has come back, and the request
# passes two flops of the destination clock, so a bundle path shorter than one
# destination period is settled before its request can be seen. The status
# bundle goes straight into core flops and gets one core period. The
# configuration bundle gets one sample period, because the datapath uses the
# set in the arithmetic of its load step. The request, the acknowledge and the
# loaded level get one core period into their first synchronizer flops.
set imf u_imf

set imf_into_sample [get_cells [list \
    $imf/u_cfg_xfer.u_req_sync.chain\[0\]* \
    $imf/u_stat_xfer.u_ack_sync.chain\[0\]*]]
set imf_into_core [get_cells [list \
    $imf/u_stat_xfer.u_req_sync.chain\[0\]* \
    $imf/u_cfg_xfer.u_ack_sync.chain\[0\]* \
    $imf/u_cfg_core.u_loaded_sync.chain\[0\]*]]

set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks clk_core] -to $imf_into_sample
set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks clk_sample] -to $imf_into_core
set_max_delay -ignore_clock_latency $sample_period \
    -from [get_cells $imf/u_cfg_xfer.bundle*] -to [get_clocks clk_sample]
set_max_delay -ignore_clock_latency $core_period \
    -from [get_cells $imf/u_stat_xfer.bundle*] -to [get_clocks clk_core]

# kap_imf makes its own clk_sample copy of the core reset, with the same
# exception as the pairs in kap_sp
set_false_path -from [get_clocks clk_core] -to [get_cells $imf/u_core_rst_sync.stage*]

# No set_clock_groups: every path between the two clocks is one of those above,
# and a clock group would hide a new crossing that someone adds without a
# synchronizer.

# Port environment
set_input_transition 20 [all_inputs -no_clocks]
set_load 2 [all_outputs]
