ndb_chk_payload.sv
ndb_checker.sv
