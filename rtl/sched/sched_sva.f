ndb_dec_sched_checker.sv
ndb_dec_sched_bind.sv
ndb_dec_sched_cover.sv
ndb_dec_sched_cover_bind.sv
