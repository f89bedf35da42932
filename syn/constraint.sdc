set clk_name core_clock
set clk_port_name i_clk
set clk_period 2003
set in_max 600
set in_min 50
set out_max 600
set out_min 50

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty 20 [get_clocks $clk_name]

set data_in [lsearch -inline -all -not -exact [all_inputs] [get_ports $clk_port_name]]
set_input_delay -max $in_max -clock $clk_name $data_in
set_input_delay -min $in_min -clock $clk_name $data_in
set_output_delay -max $out_max -clock $clk_name [all_outputs]
set_output_delay -min $out_min -clock $clk_name [all_outputs]
