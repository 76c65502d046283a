[tasks]
exclusive
credit
order
cover

[options]
exclusive: mode bmc
exclusive: depth 9
credit: mode bmc
credit: depth 10
order: mode bmc
order: depth 9
cover: mode cover
cover: depth 24

[engines]
exclusive: abc bmc3
credit: abc bmc3
order: abc bmc3
cover: smtbmc yices

[script]
exclusive: read_slang -D FORMAL -D EXCLUSIVE -I . mar_ram_tp_model.v mar_ram_tp.v mar_route_set.v mar_rt_rr.v mar_rt_arb.v mar_rt_age_key.v mar_rt_in.v mar_rt_route.v mar_rt_vca.v mar_rt_swa.v mar_router.v mar_router_formal.sv --top mar_router_formal
credit: read_slang -D FORMAL -D CREDIT -I . mar_ram_tp_model.v mar_ram_tp.v mar_route_set.v mar_rt_rr.v mar_rt_arb.v mar_rt_age_key.v mar_rt_in.v mar_rt_route.v mar_rt_vca.v mar_rt_swa.v mar_router.v mar_router_formal.sv --top mar_router_formal
order: read_slang -D FORMAL -D ORDER -I . mar_ram_tp_model.v mar_ram_tp.v mar_route_set.v mar_rt_rr.v mar_rt_arb.v mar_rt_age_key.v mar_rt_in.v mar_rt_route.v mar_rt_vca.v mar_rt_swa.v mar_router.v mar_router_formal.sv --top mar_router_formal
cover: read_slang -D FORMAL -D COVER -I . mar_ram_tp_model.v mar_ram_tp.v mar_route_set.v mar_rt_rr.v mar_rt_arb.v mar_rt_age_key.v mar_rt_in.v mar_rt_route.v mar_rt_vca.v mar_rt_swa.v mar_router.v mar_router_formal.sv --top mar_router_formal
prep -top mar_router_formal
memory_map
opt

[files]
../../rtl/include/mar_defs.vh
../../rtl/common/mar_ram_tp_model.v
../../rtl/common/mar_ram_tp.v
../../rtl/common/mar_route_set.v
../../rtl/router/mar_rt_rr.v
../../rtl/router/mar_rt_arb.v
../../rtl/router/mar_rt_age_key.v
../../rtl/router/mar_rt_in.v
../../rtl/router/mar_rt_route.v
../../rtl/router/mar_rt_vca.v
../../rtl/router/mar_rt_swa.v
../../rtl/router/mar_router.v
mar_router_formal.sv
