+incdir+rtl/include
rtl/common/mar_ram_tp_model.v
rtl/common/mar_ram_tp.v
rtl/common/mar_route_set.v
rtl/common/mar_ecc_enc.v
rtl/common/mar_ecc_dec.v
rtl/router/mar_rt_rr.v
rtl/router/mar_rt_arb.v
rtl/router/mar_rt_age_key.v
rtl/router/mar_rt_in.v
rtl/router/mar_rt_route.v
rtl/router/mar_rt_vca.v
rtl/router/mar_rt_swa.v
rtl/router/mar_rt_link_tx.v
rtl/router/mar_rt_link_rx.v
rtl/router/mar_router.v
