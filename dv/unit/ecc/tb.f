dv/unit/ecc/tb_ecc_model_pkg.sv
dv/unit/ecc/tb_ecc.sv
