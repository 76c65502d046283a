[tasks]
vca
vca_fair
vca_wait
swa
swa_wait

[options]
mode prove
vca_wait: depth 2
swa_wait: depth 2

[engines]
vca: abc pdr
vca_fair: abc pdr
vca_wait: smtbmc bitwuzla
swa: abc pdr
swa_wait: smtbmc yices

[script]
vca: read_slang -D FORMAL -I . mar_rt_rr.v mar_rt_vca.v mar_rt_vca_formal.sv --top mar_rt_vca_formal
vca: prep -top mar_rt_vca_formal
vca_fair: read_slang -D FORMAL -D FAIR -I . mar_rt_rr.v mar_rt_vca.v mar_rt_vca_formal.sv --top mar_rt_vca_formal
vca_fair: prep -top mar_rt_vca_formal
vca_fair: setundef -zero
vca_wait: read_slang -D FORMAL -D WAIT -I . mar_rt_rr.v mar_rt_vca.v mar_rt_vca_formal.sv --top mar_rt_vca_formal
vca_wait: prep -top mar_rt_vca_formal
vca_wait: setundef -zero
swa: read_slang -D FORMAL -I . mar_rt_rr.v mar_rt_arb.v mar_rt_swa.v mar_rt_swa_formal.sv --top mar_rt_swa_formal
swa: prep -top mar_rt_swa_formal
swa_wait: read_slang -D FORMAL -D WAIT -I . mar_rt_rr.v mar_rt_arb.v mar_rt_swa.v mar_rt_swa_formal.sv --top mar_rt_swa_formal
swa_wait: prep -top mar_rt_swa_formal

[files]
../../rtl/include/mar_defs.vh
../../rtl/router/mar_rt_rr.v
../../rtl/router/mar_rt_arb.v
../../rtl/router/mar_rt_vca.v
../../rtl/router/mar_rt_swa.v
vca: mar_rt_vca_formal.sv
vca_fair: mar_rt_vca_formal.sv
vca_wait: mar_rt_vca_formal.sv
swa: mar_rt_swa_formal.sv
swa_wait: mar_rt_swa_formal.sv
