ndb_estimator_checker.sv
ndb_estimator_bind.sv
