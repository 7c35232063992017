rtl/carrier_seq/msh_carrier_seq_list.sv
rtl/carrier_seq/msh_carrier_seq_lane.sv
rtl/carrier_seq/msh_carrier_seq.sv
