# Mutant 12 changes an adder bit above the slice that its only reader uses
[gold]
read_slang -I {root}/rtl/include {root}/rtl/ni/mar_ni_req_split.v --top mar_ni_req_split
prep -top mar_ni_req_split
rename -hide w:* i:* o:* %u %d

[gate]
read_slang -I {root}/rtl/include {copy}/rtl/ni/mar_ni_req_split.v --top mar_ni_req_split
prep -top mar_ni_req_split
rename -hide w:* i:* o:* %u %d

# The splitter holds no flop or memory, so every partition is combinational and a sat proof
# at depth 1 covers every input
[strategy sat]
use sat
depth 1
