[tasks]
release

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . mar_ram_tp_model.v mar_ram_tp.v mar_rt_age_key.v mar_rt_in.v mar_rt_in_formal.sv --top mar_rt_in_formal
prep -top mar_rt_in_formal
memory_map
opt

[files]
../../rtl/include/mar_defs.vh
../../rtl/common/mar_ram_tp_model.v
../../rtl/common/mar_ram_tp.v
../../rtl/router/mar_rt_age_key.v
../../rtl/router/mar_rt_in.v
mar_rt_in_formal.sv
