../../../rtl/pkg/ndb_pkg.sv
../../../rtl/seq/ndb_job_tracker.sv
../../../rtl/seq/ndb_job_tracker_checker.sv
../../../rtl/seq/ndb_job_tracker_bind.sv
../../models/ndb_tb_harness.sv
tb_job_tracker.sv
