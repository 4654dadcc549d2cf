# No result lost, duplicated or reordered, and no lookup accepted without FIFO room

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang brl_pkg.sv brl_ram_1rw.sv brl_key_fifo.sv brl_key.sv brl_key_formal.sv --top brl_key_formal
prep -top brl_key_formal
memory_map
opt -fast
opt_clean

[files]
../../rtl/brl_pkg.sv
../../rtl/brl_ram_1rw.sv
../../rtl/brl_key_fifo.sv
../../rtl/brl_key.sv
brl_key_formal.sv
