ndb_regs_checker.sv
ndb_regs_bind.sv
