+incdir+dv/tests
dv/ref/brl_ref_pkg.sv
dv/tb/brl_tb_cmd_bfm.sv
dv/tb/brl_tb_lookup_bfm.sv
dv/tb/brl_tb_axil_bfm.sv
dv/tb/brl_tb_scoreboard.sv
dv/tests/brl_tests.sv
dv/tb/brl_tb.sv
