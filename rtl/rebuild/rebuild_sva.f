ndb_rebuild_owner_checker.sv
ndb_rebuild_checker.sv
ndb_rebuild_owner_bind.sv
ndb_rebuild_bind.sv
ndb_rebuild_cover.sv
ndb_rebuild_cover_bind.sv
