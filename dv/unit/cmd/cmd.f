// brl_cmd unit test
-Wall
// Checkers disable on rst_n, which Verilator counts as a synchronous use of the asynchronous reset.
-Wno-SYNCASYNCNET
// The package carries constants for every unit, and this test uses only a few.
-Wno-UNUSEDPARAM
rtl/brl_pkg.sv
rtl/brl_fifo.sv
rtl/brl_cmd_regs.sv
rtl/brl_cmd.sv
dv/sva/brl_cmd_chk.sv
dv/ref/brl_ref_pkg.sv
dv/unit/cmd/tb_cmd.sv
--top-module tb_cmd
