# Job tracker with four slots: no slot allocated twice or lost, the lowest
# free slot first, ready exactly while a slot is free. The releases are
# assumed to name held slots, so the checker's stray-release property holds
# by assumption here.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top ndb_job_tracker_formal ndb_pkg.sv ndb_job_tracker.sv ndb_job_tracker_checker.sv ndb_job_tracker_bind.sv ndb_job_tracker_formal.sv
prep -top ndb_job_tracker_formal

[files]
../rtl/pkg/ndb_pkg.sv
../rtl/seq/ndb_job_tracker.sv
../rtl/seq/ndb_job_tracker_checker.sv
../rtl/seq/ndb_job_tracker_bind.sv
ndb_job_tracker_formal.sv
