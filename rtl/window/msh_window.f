rtl/window/msh_window.sv
