../../../rtl/pkg/ndb_pkg.sv
../../../rtl/pkg/ndb_code_pkg.sv
../../models/ndb_encoder_pkg.sv
../../models/ndb_dec_model_pkg.sv
tb_dec_stim_pkg.sv
tb_dec_check_pkg.sv
tb_dec_model.sv
