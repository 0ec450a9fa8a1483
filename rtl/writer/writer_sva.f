ndb_out_writer_sva.sv
ndb_out_writer_bind.sv
ndb_out_writer_cover.sv
ndb_out_writer_cover_bind.sv
