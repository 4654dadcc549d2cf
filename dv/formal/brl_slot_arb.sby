# No update granted a busy slot, and every waiting update granted within its bound

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang brl_pkg.sv brl_slot_arb.sv brl_slot_arb_formal.sv --top brl_slot_arb_formal
prep -top brl_slot_arb_formal

[files]
../../rtl/brl_pkg.sv
../../rtl/brl_slot_arb.sv
brl_slot_arb_formal.sv
