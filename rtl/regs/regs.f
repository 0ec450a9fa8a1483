ndb_regs_counter.sv
ndb_regs.sv
