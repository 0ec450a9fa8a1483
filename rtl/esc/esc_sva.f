ndb_escalation_checker.sv
ndb_escalation_bind.sv
