ndb_seq_pkg.sv
ndb_job_tracker.sv
ndb_seq_event_queue.sv
ndb_seq_job_table.sv
ndb_seq_ladder.sv
ndb_seq_read_ctx.sv
ndb_seq_read_grant.sv
ndb_seq_port_queue.sv
ndb_seq_ports.sv
ndb_sequencer.sv
