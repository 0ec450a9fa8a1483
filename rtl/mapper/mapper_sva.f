ndb_llr_tables_checker.sv
ndb_llr_tables_bind.sv
ndb_llr_mapper_checker.sv
ndb_llr_mapper_bind.sv
ndb_llr_mapper_cover.sv
ndb_llr_mapper_cover_bind.sv
