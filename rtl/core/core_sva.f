ndb_dec_core_checker.sv
ndb_dec_core_bind.sv
