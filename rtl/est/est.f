ndb_est_log2_table.sv
ndb_est_log2.sv
ndb_est_popcount.sv
ndb_est_count.sv
ndb_est_llr.sv
ndb_est_stats.sv
ndb_estimator.sv
