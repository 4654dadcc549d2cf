// The checkers disable on rst_n, which Verilator counts as a synchronous use of the asynchronous reset
-Wno-SYNCASYNCNET
// The shared package declares parameters for units that this bench leaves out
-Wno-UNUSEDPARAM
rtl/brl_pkg.sv
rtl/brl_fifo.sv
rtl/brl_ram_1rw.sv
rtl/brl_key_fifo.sv
rtl/brl_key.sv
rtl/brl_slot_arb.sv
dv/sva/brl_fifo_chk.sv
dv/sva/brl_key_fifo_chk.sv
dv/sva/brl_key_chk.sv
dv/sva/brl_slot_arb_chk.sv
dv/ref/brl_ref_pkg.sv
dv/unit/keyarb/tb_keyarb.sv
