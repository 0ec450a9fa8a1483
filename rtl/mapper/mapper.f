ndb_llr_tables_pkg.sv
ndb_llr_tables_walk.sv
ndb_llr_tables_engine.sv
ndb_llr_tables.sv
ndb_llr_mapper.sv
