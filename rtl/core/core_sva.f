ndb_dec_core_checker.sv
ndb_dec_core_bind.sv
ndb_dec_sched_walk_checker.sv
ndb_dec_sched_walk_bind.sv
