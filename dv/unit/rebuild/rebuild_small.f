-F rebuild.f
-GNUM_JOBS=16
-GNUM_DIES=8
