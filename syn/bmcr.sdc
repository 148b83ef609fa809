# clocks, in ps
set core_period 2604
set bit_period 40690

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name bit_clk -period $bit_period [get_ports bclk_i]

# The domains meet only through synchronizers, the port FIFOs and words that one
# side reads after a synchronized flag, so hold is not checked between the clocks
# and every path between them is bounded instead. A Gray write pointer can move
# every core cycle, so each of its bits must reach the bit-clock synchronizer
# within one core period, or the read side could take a pointer that is half
# moved. The FIFO entries and the rate and channel count are read only after a
# pointer or an enable has crossed, so one bit period is enough for them. The core
# reads a port's report two core cycles after the report's toggle, and the read
# pointer moves at most once a bit period, so one core period covers every path
# into the core clock.
set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks bit_clk] $bit_period
set_max_delay -ignore_clock_latency -from [get_cells -hierarchical *write_gray_q*] -to [get_clocks bit_clk] $core_period
set_max_delay -ignore_clock_latency -from [get_clocks bit_clk] -to [get_clocks core_clk] $core_period
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks bit_clk]
set_false_path -hold -from [get_clocks bit_clk] -to [get_clocks core_clk]

# core-domain data ports
set core_inputs [get_ports {apb_req_i* axis_req_i* time_i*}]
set core_outputs [get_ports {apb_rsp_o* axis_rsp_o* irq_o synth_freq_o* synth_freq_valid_o}]
set_input_delay -clock core_clk -max [expr {0.30 * $core_period}] $core_inputs
set_input_delay -clock core_clk -min 50 $core_inputs
set_output_delay -clock core_clk -max [expr {0.30 * $core_period}] $core_outputs
set_output_delay -clock core_clk -min 0 $core_outputs

# the synthesizer changes the word clock after a falling edge of the bit clock
set_input_delay -clock bit_clk -clock_fall -max 8000 [get_ports wclk_i]
set_input_delay -clock bit_clk -clock_fall -min 1000 [get_ports wclk_i]

# the core samples the word clock through its own synchronizer
set_false_path -from [get_ports wclk_i] -to [get_clocks core_clk]

# codec outputs leave on the falling edge and are sampled on the next rising edge
set tdm_outputs [get_ports {tdm_fsync_o* tdm_sdata_o*}]
set_output_delay -clock bit_clk -max 10000 $tdm_outputs
set_output_delay -clock bit_clk -min -2000 $tdm_outputs

# resets are asserted asynchronously and released through synchronizers
set_false_path -from [get_ports {rst_ni bclk_rst_ni}]

# the synchronized resets reach the flops unbuffered until placement, so their
# recovery checks start only once the layout sets BMCR_TIME_RESETS
if {![info exists ::env(BMCR_TIME_RESETS)]} {
  set_false_path -to [all_registers -async_pins]
}
