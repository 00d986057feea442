[options]
splitnets on

[gold]
read_slang -D SYNTHESIS --keep-hierarchy @FILES@ --top @TOP@
prep -flatten -top @TOP@

[gate]
read_verilog @NETLIST@
prep -flatten -top @TOP@

# ports and the TMR copies only, each copy by its own name, so every copy is a
# cut point of its own and a merged copy shows as a changed next state; a
# combinational net that keeps its name in the netlist need not carry the same
# function there, so such nets are not matched
[match *]
nodefault
gold-match /^[a-z0-9_]+_[io](\[[0-9]+\])?$/
gold-match /^(.*\.)?u_copy[0-2]\.value_q(\[[0-9]+\])?$/

# one partition for each copy and one for the outputs; merging partitions would
# hide the copies again and must not be added
[collect *]
group /^(.*\.)?u_copy0\.value_q.*/
group /^(.*\.)?u_copy1\.value_q.*/
group /^(.*\.)?u_copy2\.value_q.*/
group /^[a-z0-9_]+_o(\[[0-9]+\])?$/

[strategy sat]
use sat
depth 5
