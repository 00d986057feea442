rtl/fault/mnc_fault_pkg.sv
rtl/fault/mnc_fault_check.sv
rtl/fault/mnc_fault_dispatch.sv
rtl/fault/mnc_fault_wdog.sv
rtl/fault/mnc_fault_log.sv
rtl/fault/mnc_fault_stats.sv
rtl/fault/mnc_fault_out.sv
rtl/fault/mnc_fault_ports.sv
rtl/fault/mnc_fault_events.sv
rtl/fault/mnc_fault_issue.sv
rtl/fault/mnc_fault_enc.sv
rtl/fault/mnc_fault.sv
