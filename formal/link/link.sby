[tasks]
pair
cover

[options]
pair: mode bmc
pair: depth 14
cover: mode cover
cover: depth 14

[engines]
pair: abc bmc3
cover: smtbmc yices

[script]
pair: read_slang -D FORMAL -D ORDER -D CREDIT -D BOUND -I . mar_ecc_enc.v mar_ecc_dec.v mar_ram_tp_model.v mar_ram_tp.v mar_rt_link_tx.v mar_rt_link_rx.v mar_link_formal.sv --top mar_link_formal
cover: read_slang -D FORMAL -D COVER -I . mar_ecc_enc.v mar_ecc_dec.v mar_ram_tp_model.v mar_ram_tp.v mar_rt_link_tx.v mar_rt_link_rx.v mar_link_formal.sv --top mar_link_formal
prep -top mar_link_formal
memory_map
opt

[files]
../../rtl/include/mar_defs.vh
../../rtl/common/mar_ecc_enc.v
../../rtl/common/mar_ecc_dec.v
../../rtl/common/mar_ram_tp_model.v
../../rtl/common/mar_ram_tp.v
../../rtl/router/mar_rt_link_tx.v
../../rtl/router/mar_rt_link_rx.v
mar_link_formal.sv
