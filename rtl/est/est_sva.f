ndb_estimator_checker.sv
ndb_estimator_bind.sv
ndb_estimator_cover.sv
ndb_estimator_cover_bind.sv
