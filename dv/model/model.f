+incdir+dv/model
dv/model/mnc_model_pkg.sv
