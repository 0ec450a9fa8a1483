ndb_ingress_pbuf.sv
ndb_ingress.sv
