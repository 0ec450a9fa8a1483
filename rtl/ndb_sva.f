-F common/common_sva.f
-F ingress/ingress_sva.f
-F mapper/mapper_sva.f
-F sched/sched_sva.f
-F core/core_sva.f
-F seq/seq_sva.f
-F checker/checker_sva.f
-F writer/writer_sva.f
-F regs/regs_sva.f
-F esc/esc_sva.f
-F rebuild/rebuild_sva.f
-F est/est_sva.f
