// brl_acl_upd unit test, with brl_acl_probe holding the banks
-Wall
// Checkers disable on rst_n, which Verilator counts as a synchronous use of the asynchronous reset.
-Wno-SYNCASYNCNET
// The package carries constants for every unit, and this test uses only a few.
-Wno-UNUSEDPARAM
rtl/brl_pkg.sv
rtl/brl_ram_1rw.sv
rtl/brl_acl_probe.sv
rtl/brl_acl_stash.sv
rtl/brl_acl_port.sv
rtl/brl_acl_clean.sv
rtl/brl_acl_upd.sv
dv/sva/brl_acl_upd_chk.sv
dv/unit/acl_upd/tb_acl_upd.sv
--top-module tb_acl_upd
