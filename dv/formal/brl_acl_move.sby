# A rule live in the looked-up version matches at every clock, moves included.
# The reach task must find the watched rule moved beside a checked lookup
# within the same depth, or the bounded proof says nothing about moves.

[tasks]
bmc
reach

[options]
bmc: mode bmc
reach: mode cover
reach: vcd off
depth 35

[engines]
smtbmc bitwuzla

[script]
# The RTL comes from the small build's file list, so the proof follows
# modules added to the ACL units
read_slang -D BRL_BUILD_FORMAL -G WARM_ADDS=7 -f rtl/brl_small.f brl_acl_move_formal.sv --top brl_acl_move_formal
prep -top brl_acl_move_formal
# Reset, the initialization pass and the warm-up adds run in simulation, and
# the proof starts from the state they leave, two clocks before the last
# warm-up add completes. Yosys simulates no formal cells, so they are lowered
# first.
chformal -lower
sim -clock clk -zinit -n 71 -w
# The bucket banks become flops so that their constant bits fold away. The
# written-bucket list of cleanup stays a memory, because mapping its 2,048
# entries would multiply the model.
memory_map t:$mem_v2 r:SIZE<1024 %i
opt -fast
# Flops without a reset and the banks start at zero, which lets the constant
# key bits fold away
setundef -zero -init
opt
opt_clean

[files]
../../rtl
brl_acl_move_formal.sv
