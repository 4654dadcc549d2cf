rtl/brl_ram_1rw.sv
dv/unit/ram/tb_ram.sv
