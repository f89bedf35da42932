set clk_name core_clock
set clk_port_name i_clk
set clk_period 2003
set in_max 600
set out_max 600
set out_min 50

# The minimum input delay is the clock-to-QN delay of DFFHQNx1_ASAP7_75t_R,
# the fastest flop that the flow maps to, as the launching flop of the
# neighbouring unit with no wire after it. The value is the smallest falling
# entry of its table in asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib (32.2 ps at
# 5 ps clock slew and 0.72 fF).
set in_min 32

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty 20 [get_clocks $clk_name]

# A unit's ports face flops of the neighbouring units on the same clock tree,
# so port delays are taken from a virtual clock and carry the insertion delay
# measured on the routed units (61 to 144 ps). Without it every input
# captured straight into a flop needs a hold buffer that the block never has.
set io_clk_name io_clock
set io_latency_min 61
set io_latency_max 144
create_clock -name $io_clk_name -period $clk_period
set_clock_uncertainty 20 [get_clocks $io_clk_name]

# The insertion delay is added to the port delays instead of being set as
# latency of the virtual clock, because clock-tree synthesis in this OpenROAD
# marks every clock as propagated and drops that latency. The sums are those
# of a latency of 61 ps early and 144 ps late: launch late for setup and early
# for hold at the inputs, capture early for setup and late for hold at the
# outputs.
set data_in [lsearch -inline -all -not -exact [all_inputs] [get_ports $clk_port_name]]
set_input_delay -max [expr {$io_latency_max + $in_max}] -clock $io_clk_name $data_in
set_input_delay -min [expr {$io_latency_min + $in_min}] -clock $io_clk_name $data_in
set_output_delay -max [expr {$out_max - $io_latency_min}] -clock $io_clk_name [all_outputs]
set_output_delay -min [expr {$out_min - $io_latency_max}] -clock $io_clk_name [all_outputs]

# neighbouring flop at every data port
# The load is the D pin of DFFHQNx1_ASAP7_75t_R, the larger of its fast and
# slow corner values (0.621 fF in the FF library).
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -pin QN $data_in
set_load 0.621 [all_outputs]
