ndb_dec_sched_checker.sv
ndb_dec_sched_bind.sv
