ndb_checker_sva.sv
ndb_checker_bind.sv
