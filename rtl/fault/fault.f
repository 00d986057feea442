rtl/fault/mnc_fault_pkg.sv
rtl/fault/mnc_fault_check.sv
rtl/fault/mnc_fault_out.sv
rtl/fault/mnc_fault_issue.sv
rtl/fault/mnc_fault.sv
