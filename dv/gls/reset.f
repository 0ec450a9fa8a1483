../../rtl/pkg/ndb_pkg.sv
ndb_top.sv
tb_gls_reset.sv
