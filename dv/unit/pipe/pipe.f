// The unit test compiles part of the design, so package constants that only
// other units use would be reported as unused.
-Wno-UNUSEDPARAM
rtl/brl_pkg.sv
rtl/brl_ram_1rw.sv
rtl/brl_ram_lanes.sv
rtl/brl_lpm_level.sv
rtl/brl_lpm_pipe.sv
dv/sva/brl_lpm_pipe_chk.sv
dv/ref/brl_ref_pkg.sv
dv/unit/pipe/tb_pipe_pkg.sv
dv/unit/pipe/tb_pipe.sv
