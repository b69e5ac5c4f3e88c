# Constraints for one unit built as its own top (times in ps, loads in fF)

set core_period 2500
set sample_period 31250

# Clocks
create_clock -name clk_core -period $core_period [get_ports clk_core]
if {[llength [get_ports -quiet clk_sample]] > 0} {
  create_clock -name clk_sample -period $sample_period [get_ports clk_sample]

  set_clock_uncertainty -setup 200 [get_clocks clk_sample]
  set_clock_uncertainty -hold 20 [get_clocks clk_sample]
}
set_clock_uncertainty -setup 100 [get_clocks clk_core]
set_clock_uncertainty -hold 20 [get_clocks clk_core]

# Port groups. Inside the block a unit's resets come from a kap_sync_rst, so
# they release on the clock edge and are timed like any other input here.
# The capture register and the mitigated samples pass between kap_sp and
# kap_imf on clk_sample, so those ports belong to the sample clock.
set sample_ports {sp_cap_valid sp_cap_i sp_cap_q imf_valid imf_i imf_q}
set sample_inputs [get_ports -quiet -filter "direction == input" \
    [concat {sample_valid sample_i sample_q rst_sample_n} $sample_ports]]
set sample_outputs [get_ports -quiet -filter "direction == output" $sample_ports]
set core_inputs [all_inputs -no_clocks]
foreach port $sample_inputs {
  set core_inputs [delete_from_list $core_inputs $port]
}
set core_outputs [all_outputs]
foreach port $sample_outputs {
  set core_outputs [delete_from_list $core_outputs $port]
}

# Core-clock ports
set_input_delay -max [expr {0.40 * $core_period}] -clock clk_core $core_inputs
set_input_delay -min [expr {0.05 * $core_period}] -clock clk_core $core_inputs
set_output_delay -max [expr {0.40 * $core_period}] -clock clk_core $core_outputs
set_output_delay -min [expr {-0.02 * $core_period}] -clock clk_core $core_outputs

# Sample-clock ports
if {[llength $sample_inputs] > 0} {
  set_input_delay -max [expr {0.40 * $sample_period}] -clock clk_sample $sample_inputs
  set_input_delay -min [expr {0.02 * $sample_period}] -clock clk_sample $sample_inputs
}
if {[llength $sample_outputs] > 0} {
  set_output_delay -max [expr {0.40 * $sample_period}] -clock clk_sample $sample_outputs
  set_output_delay -min [expr {-0.02 * $sample_period}] -clock clk_sample $sample_outputs
}

# Sample FIFO crossing
#
# These are the block's exceptions (see the top-level constraints), with the
# names that kap_sp has as a top. The FIFO pointers, the stored words and the
# handshake get one core period of data path, hold is not checked between the
# clocks, and the core reset into the sample-side reset synchronizers is not
# timed against clk_core.
if {[llength [get_cells -quiet u_fifo.mem*]] > 0} {
  set gray_into_core [get_cells [list \
      u_fifo.u_wr_gray_sync.g_bit*.u_sync.chain\[0\]* \
      u_fifo.u_wr_up_sync.chain\[0\]*]]
  set gray_into_sample [get_cells [list \
      u_fifo.u_rd_gray_sync.g_bit*.u_sync.chain\[0\]* \
      u_fifo.u_rd_ack_sync.chain\[0\]*]]
  set_max_delay -ignore_clock_latency $core_period \
      -from [get_clocks clk_sample] -to $gray_into_core
  set_max_delay -ignore_clock_latency $core_period \
      -from [get_clocks clk_core] -to $gray_into_sample
  set_max_delay -ignore_clock_latency $core_period \
      -from [get_cells u_fifo.mem*] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_sample] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_sample]
  set_false_path -from [get_ports rst_core_n] \
      -to [get_cells [list u_core_rst_sync.stage* u_fifo.u_wr_rst.stage*]]
}

# Interference mitigation crossings
#
# The bundle crossings of the top-level constraints, with the names that
# kap_imf has as a top: one sample period of data path from the configuration
# bundle's flops and one core period from the status bundle's flops to their
# destination clocks, one core period into the first flop of each
# synchronizer, no hold check between the clocks, and the core reset into the
# sample-side reset synchronizer not timed against clk_core.
if {[llength [get_cells -quiet u_cfg_xfer.bundle*]] > 0} {
  set_max_delay -ignore_clock_latency $core_period \
      -from [get_clocks clk_core] -to [get_cells [list \
      u_cfg_xfer.u_req_sync.chain\[0\]* \
      u_stat_xfer.u_ack_sync.chain\[0\]*]]
  set_max_delay -ignore_clock_latency $core_period \
      -from [get_clocks clk_sample] -to [get_cells [list \
      u_stat_xfer.u_req_sync.chain\[0\]* \
      u_cfg_xfer.u_ack_sync.chain\[0\]* \
      u_cfg_core.u_loaded_sync.chain\[0\]*]]
  set_max_delay -ignore_clock_latency $sample_period \
      -from [get_cells u_cfg_xfer.bundle*] -to [get_clocks clk_sample]
  set_max_delay -ignore_clock_latency $core_period \
      -from [get_cells u_stat_xfer.bundle*] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_sample] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_sample]
  set_false_path -from [get_ports rst_core_n] -to [get_cells u_core_rst_sync.stage*]
}

# Port environment
set_input_transition 20 [all_inputs -no_clocks]
set_load 2 [all_outputs]
