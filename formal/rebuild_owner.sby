# Rebuild buffer owner with four job slots and four dies: one owner, changed
# only by a grant or a release, grants in request order as soon as the buffer
# is free, the member mask cleared at a grant and set only by the members
# combined, and the read count in range. The bench assumes that a member is
# combined at most once, so the checker's property of that name holds by
# assumption here, and rebuild_engine.sby checks it on the engine.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top ndb_rebuild_owner_formal ndb_pkg.sv ndb_fifo.sv ndb_rebuild_owner.sv ndb_rebuild_owner_checker.sv ndb_rebuild_owner_bind.sv ndb_rebuild_owner_formal.sv
prep -top ndb_rebuild_owner_formal

[files]
../rtl/pkg/ndb_pkg.sv
../rtl/common/ndb_fifo.sv
../rtl/rebuild/ndb_rebuild_owner.sv
../rtl/rebuild/ndb_rebuild_owner_checker.sv
../rtl/rebuild/ndb_rebuild_owner_bind.sv
ndb_rebuild_owner_formal.sv
