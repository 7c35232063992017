rtl/window/chk/msh_window_chk.sv
