[tasks]
credit_order
cover

[options]
credit_order: mode prove
credit_order: depth 2
cover: mode cover
cover: depth 24

[engines]
credit_order: smtbmc bitwuzla
cover: smtbmc yices

[script]
credit_order: read_slang -D FORMAL -D CREDIT -D ORDER -D INVARIANTS -I . mar_ram_tp_model.v mar_ram_tp.v mar_ecc_enc.v mar_ecc_dec.v mar_route_set.v mar_rt_rr.v mar_rt_arb.v mar_rt_age_key.v mar_rt_in.v mar_rt_route.v mar_rt_vca.v mar_rt_swa.v mar_rt_link_tx.v mar_rt_link_rx.v mar_router.v mar_router_formal.sv --top mar_router_formal
cover: read_slang -D FORMAL -D COVER -I . mar_ram_tp_model.v mar_ram_tp.v mar_ecc_enc.v mar_ecc_dec.v mar_route_set.v mar_rt_rr.v mar_rt_arb.v mar_rt_age_key.v mar_rt_in.v mar_rt_route.v mar_rt_vca.v mar_rt_swa.v mar_rt_link_tx.v mar_rt_link_rx.v mar_router.v mar_router_formal.sv --top mar_router_formal
prep -top mar_router_formal
memory_map
opt

[files]
../../rtl/include/mar_defs.vh
../../rtl/common/mar_ram_tp_model.v
../../rtl/common/mar_ram_tp.v
../../rtl/common/mar_ecc_enc.v
../../rtl/common/mar_ecc_dec.v
../../rtl/common/mar_route_set.v
../../rtl/router/mar_rt_rr.v
../../rtl/router/mar_rt_arb.v
../../rtl/router/mar_rt_age_key.v
../../rtl/router/mar_rt_in.v
../../rtl/router/mar_rt_route.v
../../rtl/router/mar_rt_vca.v
../../rtl/router/mar_rt_swa.v
../../rtl/router/mar_rt_link_tx.v
../../rtl/router/mar_rt_link_rx.v
../../rtl/router/mar_router.v
mar_router_formal.sv
