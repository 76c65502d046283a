# Mutant 28 changes the reset value of the injection link's VC field
[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -D FORMAL -I . mar_rr_arb.v mar_ni_port.v mar_ni_port_gate.v mar_ni_port_miter.sv --top mar_ni_port_miter
prep -top mar_ni_port_miter
memory_map

[files]
{root}/rtl/include/mar_defs.vh
{root}/rtl/common/mar_rr_arb.v
{root}/rtl/ni/mar_ni_port.v
{gate}
{root}/dv/mutants/equivalence/mar_ni_port_miter.sv
