-F ndb_files.f
-GNUM_CORES=1
-GNUM_JOBS=16
-GNUM_DIES=8
-GNUM_READ_CTX=8
-GNUM_PLANE_BUFS=8
-GNUM_ESC_ENTRIES=8
