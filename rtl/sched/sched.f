rtl/sched/mnc_sched_pkg.sv
rtl/sched/mnc_sched_mod.sv
rtl/sched/mnc_sched_skid.sv
rtl/sched/mnc_sched_load.sv
rtl/sched/mnc_sched_stream.sv
rtl/sched/mnc_sched_compare.sv
rtl/sched/mnc_sched_lockstep.sv
rtl/sched/mnc_sched.sv
