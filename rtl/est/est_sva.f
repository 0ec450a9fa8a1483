ndb_estimator_checker.sv
ndb_est_stats_checker.sv
ndb_estimator_bind.sv
ndb_estimator_cover.sv
ndb_est_stats_cover.sv
ndb_estimator_cover_bind.sv
