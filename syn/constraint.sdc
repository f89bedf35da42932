set clk_name core_clock
set clk_port_name i_clk
set clk_period 2003
set in_max 600
set in_min 50
set out_max 600
set out_min 50

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty 20 [get_clocks $clk_name]

# A unit's ports face flops of the neighbouring units on the same clock tree,
# so port delays are taken from a virtual clock that carries the insertion
# delay measured on the routed units (61 to 144 ps). Without it every input
# captured straight into a flop needs a hold buffer that the block never has.
set io_clk_name io_clock
set io_latency_min 60
set io_latency_max 140
create_clock -name $io_clk_name -period $clk_period
set_clock_latency -min $io_latency_min [get_clocks $io_clk_name]
set_clock_latency -max $io_latency_max [get_clocks $io_clk_name]
set_clock_uncertainty 20 [get_clocks $io_clk_name]

set data_in [lsearch -inline -all -not -exact [all_inputs] [get_ports $clk_port_name]]
set_input_delay -max $in_max -clock $io_clk_name $data_in
set_input_delay -min $in_min -clock $io_clk_name $data_in
set_output_delay -max $out_max -clock $io_clk_name [all_outputs]
set_output_delay -min $out_min -clock $io_clk_name [all_outputs]
