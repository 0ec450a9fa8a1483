ndb_rebuild_owner.sv
ndb_rebuild_buffer.sv
ndb_rebuild_xor.sv
ndb_rebuild.sv
