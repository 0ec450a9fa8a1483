-F regs.f
-GNUM_CORES=1
-GNUM_JOBS=16
-GNUM_DIES=8
-GNUM_ESC_ENTRIES=8
