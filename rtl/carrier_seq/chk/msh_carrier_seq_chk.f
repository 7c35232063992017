rtl/carrier_seq/chk/msh_carrier_seq_chk.sv
