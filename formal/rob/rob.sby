[tasks]
order
progress
cover
bound

[options]
order: mode prove
order: depth 2
progress: mode prove
progress: depth 2
cover: mode cover
cover: depth 16
bound: mode cover
bound: depth 11

[engines]
order: smtbmc bitwuzla
progress: smtbmc boolector
cover: smtbmc yices
bound: smtbmc yices

[script]
order: read_slang -D FORMAL -D ORDER -I . mar_ni_rob_order.v mar_ni_rob_order_formal.sv --top mar_ni_rob_order_formal
progress: read_slang -D FORMAL -D ORDER -D PROGRESS -I . mar_ni_rob_order.v mar_ni_rob_order_formal.sv --top mar_ni_rob_order_formal
cover: read_slang -D FORMAL -D COVER -I . mar_ni_rob_order.v mar_ni_rob_order_formal.sv --top mar_ni_rob_order_formal
bound: read_slang -D FORMAL -D ORDER -D COVER -D PROGRESS -I . mar_ni_rob_order.v mar_ni_rob_order_formal.sv --top mar_ni_rob_order_formal
prep -top mar_ni_rob_order_formal
memory_map
setundef -zero

[files]
../../rtl/include/mar_defs.vh
../../rtl/ni/mar_ni_rob_order.v
mar_ni_rob_order_formal.sv
