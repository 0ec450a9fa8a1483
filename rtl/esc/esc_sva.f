ndb_escalation_checker.sv
ndb_escalation_bind.sv
ndb_escalation_cover.sv
ndb_escalation_cover_bind.sv
