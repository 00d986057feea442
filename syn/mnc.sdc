# 64 MHz
create_clock -name clk -period 15.625 [get_ports clk_i]
set_clock_uncertainty 0.3 [get_clocks clk]

# Ports are timed against the same clock, with separate max and min delays. The bus
# partner's outputs change no sooner than 0.5 ns after the edge, and the block holds its
# own outputs for as long.
set data_inputs [get_ports {apb_req_i* axi_resp_i*}]
set_input_delay -clock clk -max 6.0 $data_inputs
set_input_delay -clock clk -min 0.5 $data_inputs
set_output_delay -clock clk -max 6.0 [all_outputs]
set_output_delay -clock clk -min -0.5 [all_outputs]

# the reset input only feeds the synchronizer's asynchronous clears
set_input_delay -clock clk -max 6.0 [get_ports rst_ni]
set_input_delay -clock clk -min 0.5 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
