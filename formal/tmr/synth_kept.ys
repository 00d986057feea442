read_slang -D SYNTHESIS --keep-hierarchy @FILES@ --top @TOP@
# share is left out because it ran for more than eight minutes on mnc_fault,
# and it joins arithmetic cells, not registers
synth -flatten -noshare -top @TOP@
write_verilog -noattr @NETLIST@
