ndb_regs_counter.sv
ndb_regs_retry.sv
ndb_regs_window.sv
ndb_regs.sv
