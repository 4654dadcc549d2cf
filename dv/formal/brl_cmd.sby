# Every accepted command completes exactly once and in order

[options]
mode prove

[engines]
abc pdr

[script]
read_slang brl_pkg.sv brl_fifo.sv brl_cmd_regs.sv brl_cmd.sv brl_cmd_formal.sv --top brl_cmd_formal
prep -top brl_cmd_formal

[files]
../../rtl/brl_pkg.sv
../../rtl/brl_fifo.sv
../../rtl/brl_cmd_regs.sv
../../rtl/brl_cmd.sv
brl_cmd_formal.sv
