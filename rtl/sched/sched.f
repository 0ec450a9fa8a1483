ndb_sched_llr_banks.sv
ndb_sched_hd_banks.sv
ndb_job_history.sv
ndb_dec_sched.sv
