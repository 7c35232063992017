rtl/regfile/chk/msh_regfile_chk.sv
