# Estimator statistics in both builds against a mutated copy of ndb_est_stats.sv ({mutant})

[gold]
read_slang --top ndb_est_stats_eqy {root}/rtl/pkg/ndb_pkg.sv {root}/rtl/est/ndb_est_stats.sv {root}/formal/eqy/ndb_est_stats_eqy.sv
prep -top ndb_est_stats_eqy
memory_map

[gate]
read_slang --top ndb_est_stats_eqy {root}/rtl/pkg/ndb_pkg.sv {mutant} {root}/formal/eqy/ndb_est_stats_eqy.sv
prep -top ndb_est_stats_eqy
memory_map

[strategy sat]
use sat
depth 2
