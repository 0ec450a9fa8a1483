../../../rtl/pkg/ndb_code_pkg.sv
tb_code_table.sv
