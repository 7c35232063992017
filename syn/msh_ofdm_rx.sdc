# Receiver constraints: one 64 MHz clock, every port timed against it

set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

set data_inputs [get_ports {adc* m_axis_tready psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set data_outputs [get_ports {tuner* m_axis_tvalid m_axis_tdata* m_axis_tuser* m_axis_tlast pready prdata* pslverr irq}]

# The tuner, the downstream and the host bus each take about a third of the period
set_input_delay -max 5.0 -clock clk $data_inputs
set_input_delay -min 0.5 -clock clk $data_inputs
set_output_delay -max 5.0 -clock clk $data_outputs
set_output_delay -min 0.5 -clock clk $data_outputs

# The reset enters through a synchronizer, so only its release inside the block is timed
set_input_delay -max 5.0 -clock clk [get_ports rst_n]
set_input_delay -min 0.5 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]

set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]
