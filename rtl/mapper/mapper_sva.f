ndb_llr_mapper_checker.sv
ndb_llr_mapper_bind.sv
