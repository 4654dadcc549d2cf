# No granule handed out again is read by a lookup that was in flight when it was handed out

[options]
mode prove
timeout 280

[engines]
abc pdr

[script]
read_slang -D BRL_BUILD_FORMAL -f rtl/brl_small.f brl_free_list_formal.sv --top brl_free_list_formal
prep -top brl_free_list_formal

[files]
../../rtl
brl_free_list_formal.sv
