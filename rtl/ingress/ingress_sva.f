ndb_ingress_checker.sv
ndb_ingress_bind.sv
