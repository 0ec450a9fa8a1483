-F escalation.f
-GNUM_JOBS=16
-GNUM_DIES=8
-GNUM_ESC_ENTRIES=8
