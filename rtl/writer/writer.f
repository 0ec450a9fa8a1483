ndb_out_pkg.sv
ndb_out_fetch.sv
ndb_out_burst.sv
ndb_out_aw.sv
ndb_out_wdata.sv
ndb_out_cpl.sv
ndb_out_writer.sv
