ndb_job_tracker_checker.sv
ndb_seq_grant_checker.sv
ndb_seq_ctx_checker.sv
ndb_sequencer_checker.sv
ndb_job_tracker_bind.sv
ndb_seq_bind.sv
ndb_seq_cover.sv
ndb_seq_cover_bind.sv
