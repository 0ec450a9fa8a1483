ndb_llr_tables.sv
ndb_llr_mapper.sv
