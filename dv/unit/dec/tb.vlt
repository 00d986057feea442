`verilator_config
// the neighbour models update their queues and indices with blocking statements inside clocked processes
lint_off -rule BLKSEQ -file "*dv/unit/dec/*"
// the unused status ports of the decoder are observed only in waveforms
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/dec/*"
// the stimulus classes belong to this testbench alone and stay in its file
lint_off -rule DECLFILENAME -file "*dv/unit/dec/tb.sv"
// every checker process counts into the one error total
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/dec/tb.sv"
// the assertions take the reset in their disable condition
lint_off -rule SYNCASYNCNET -file "*dv/unit/dec/tb.sv"
// reported on the loop that fills the noise lanes, whose result is used
lint_off -rule UNUSEDLOOP -file "*dv/unit/dec/tb.sv"
