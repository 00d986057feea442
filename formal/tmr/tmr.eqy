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
gold-match /^(.*\.)?u_copy0\.d_i(\[[0-9]+\])?$/

# one partition for each copy of each register and one for the outputs; merging
# partitions would hide the copies again and must not be added
[collect *]
group /^((.*\.)?u_copy[0-2])\.value_q(\[0\])?$/ /^\1\.value_q(\[[0-9]+\])?$/
group /^((.*\.)?u_copy0)\.d_i(\[0\])?$/ /^\1\.d_i(\[[0-9]+\])?$/
group /^[a-z0-9_]+_o(\[[0-9]+\])?$/

# an output that equals part of the voted state is a cut point in the RTL's copy
# partitions but need not be one in the netlist, so those partitions take the
# output's definition from the RTL instead of a free input
[partition *]
amend /^[a-z0-9_]+_o(\[[0-9]+\])?$/

# a next state that feeds the next state of another register is a cut point
# there, and either side may read the cut net or rebuild its value from the
# copies, so each next-state partition (named by bit 0) takes the RTL's
# definition of the others
amend /^(.*\.)?u_copy0\.d_i(\[[0-9]+\])?$/ /^(.*\.)?u_copy0\.d_i(\[0\])?$/

# a next-state bit that the netlist ties to a constant is cut in the RTL, but
# the netlist's copies load the constant and not the cut, so the copy
# partitions take that bit's RTL definition (the make file lists the bits)
@AMEND_TIED@

# the partitions between the copies are combinational, which abc proves quickly
# even through adders and comparators, where the sat strategy ran for minutes
[strategy pdr]
use sby
engine abc dc2; fraig; pdr
# a counterexample is kept as a witness (trace.yw) and not replayed into a
# VCD, because on mnc_fault the replay ran far longer than the proof
option vcd off
depth 5
timeout 1800

[strategy sat]
use sat
depth 5
