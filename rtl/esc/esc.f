ndb_esc_ring.sv
ndb_escalation.sv
