+incdir+rtl/include
rtl/common/mar_fifo.v
rtl/common/mar_rr_arb.v
rtl/common/mar_sync_cell.v
rtl/common/mar_rst_sync.v
rtl/common/mar_ram_sp_model.v
rtl/common/mar_ram_sp.v
rtl/common/mar_ram_tp_model.v
rtl/common/mar_ram_tp.v
rtl/common/mar_route_set.v
rtl/common/mar_ecc_enc.v
rtl/common/mar_ecc_dec.v
rtl/cdc/mar_cdc_side.v
rtl/cdc/mar_cdc_fifo.v
rtl/cdc/mar_cdc_mgr.v
rtl/cdc/mar_cdc_sub.v
rtl/cdc/mar_cdc.v
rtl/ni/mar_regs.v
rtl/ni/mar_qos.v
rtl/ni/mar_ni_req_decode.v
rtl/ni/mar_ni_req_accept.v
rtl/ni/mar_ni_req_split.v
rtl/ni/mar_ni_req_buffer.v
rtl/ni/mar_ni_req_pack.v
rtl/ni/mar_ni_req_table.v
rtl/ni/mar_ni_req_group.v
rtl/ni/mar_ni_req_rd.v
rtl/ni/mar_ni_req_wr.v
rtl/ni/mar_ni_req.v
rtl/ni/mar_ni_rob_unpack.v
rtl/ni/mar_ni_rob_order.v
rtl/ni/mar_ni_rob_alloc.v
rtl/ni/mar_ni_rob.v
rtl/ni/mar_ni_tgt_fetch.v
rtl/ni/mar_ni_tgt_eject.v
rtl/ni/mar_ni_tgt_wstore.v
rtl/ni/mar_ni_tgt_worder.v
rtl/ni/mar_ni_tgt_wtab.v
rtl/ni/mar_ni_tgt_rtab.v
rtl/ni/mar_ni_tgt.v
rtl/ni/mar_ni_port.v
rtl/ni/mar_ni.v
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
rtl/top/mar_link_channel.v
rtl/top/mar_node.v
rtl/top/mar_mesh.v
