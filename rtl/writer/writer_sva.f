ndb_out_writer_sva.sv
ndb_out_writer_bind.sv
