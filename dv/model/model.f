gsi_model_pkg.sv
