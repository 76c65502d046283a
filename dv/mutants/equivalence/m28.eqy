# Mutant 28 changes the reset value of the injection link's VC field
[gold]
read_slang -I {root}/rtl/include {root}/rtl/common/mar_rr_arb.v {root}/rtl/ni/mar_ni_port.v {root}/dv/mutants/equivalence/mar_ni_port_link.sv --top mar_ni_port_link
prep -top mar_ni_port_link
memory -nomap
memory_map
flatten

[gate]
read_slang -I {copy}/rtl/include {copy}/rtl/common/mar_rr_arb.v {copy}/rtl/ni/mar_ni_port.v {root}/dv/mutants/equivalence/mar_ni_port_link.sv --top mar_ni_port_link
prep -top mar_ni_port_link
memory -nomap
memory_map
flatten

# Keep the reset and the link's valid and VC flops in one partition
[match *]
gold-nomatch *powered_reg*
gold-nomatch u_port.rst_n
gold-nomatch *flit_valid_reg*
gold-nomatch *flit_vc_reg*
gold-nomatch flit_valid
gold-nomatch u_port.m_flit_valid
gold-nomatch u_port.m_flit_vc
gold-nomatch flit_vc
gold-nomatch seen
gold-nomatch flit_head
gold-nomatch flit_tail
gold-nomatch flit_data

# Prove the masked outputs together, so the valid bit is not cut from the fields it masks, and
# each wide bus in one partition
[collect *]
group link_*
group *data*
group *credit_count*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 5
