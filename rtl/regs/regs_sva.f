ndb_regs_checker.sv
ndb_regs_retry_checker.sv
ndb_regs_bind.sv
