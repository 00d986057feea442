rtl/shift/mnc_shift.sv
