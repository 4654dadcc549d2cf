# Row 5 changes only the clamp of carry_d.level_limit, so we compare the logic
# cone of carry_d alone. Everything else in brl_lpm_pipe is the same text.

[gold]
read_slang gold/brl_pkg.sv gold/brl_ram_1rw.sv gold/brl_ram_lanes.sv gold/brl_lpm_level.sv gold/brl_lpm_pipe.sv --top brl_lpm_pipe
prep -top brl_lpm_pipe
expose w:carry_d
select -set cone brl_lpm_pipe/w:carry_d %ci*
delete brl_lpm_pipe/* @cone %d
opt_clean -purge

[gate]
read_slang rtl/brl_pkg.sv rtl/brl_ram_1rw.sv rtl/brl_ram_lanes.sv rtl/brl_lpm_level.sv rtl/brl_lpm_pipe.sv --top brl_lpm_pipe
prep -top brl_lpm_pipe
expose w:carry_d
select -set cone brl_lpm_pipe/w:carry_d %ci*
delete brl_lpm_pipe/* @cone %d
opt_clean -purge

[strategy sat]
use sat
depth 1
