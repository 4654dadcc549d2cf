# A rule live in the looked-up version matches at every clock, moves included.
# The reach task must find a checked lookup during a cuckoo move within the
# same depth, or the bounded proof says nothing about moves.

[tasks]
bmc
reach

[options]
bmc: mode bmc
reach: mode cover
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D BRL_BUILD_FORMAL brl_pkg.sv brl_ram_1rw.sv brl_acl_probe.sv brl_acl_clean.sv brl_acl_upd.sv brl_acl_move_formal.sv --top brl_acl_move_formal
prep -top brl_acl_move_formal
memory_map
opt -fast
# Flops without a reset and the banks start at zero, which lets the constant
# key bits fold away
setundef -zero -init
opt
opt_clean

[files]
../../rtl/brl_pkg.sv
../../rtl/brl_ram_1rw.sv
../../rtl/brl_acl_probe.sv
../../rtl/brl_acl_clean.sv
../../rtl/brl_acl_upd.sv
brl_acl_move_formal.sv
