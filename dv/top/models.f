../../rtl/pkg/ndb_pkg.sv
../../rtl/pkg/ndb_code_pkg.sv
-F ../models/ndb_tb_models.f
tb_models.sv
