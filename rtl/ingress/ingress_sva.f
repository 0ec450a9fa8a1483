ndb_ingress_checker.sv
ndb_ingress_bind.sv
ndb_ingress_cover.sv
ndb_ingress_cover_bind.sv
