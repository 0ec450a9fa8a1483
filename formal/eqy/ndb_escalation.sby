# Escalation queue against a mutated copy of ndb_escalation.sv ({mutant}), by
# induction over a miter of the two. The mutated module is renamed with the
# suffix _mutant. The ring RAM has no contents here: both copies read the
# miter's free read data. That stands for the real RAMs because the miter
# asserts that both see the same port inputs in every cycle.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top ndb_escalation_miter {root}/rtl/pkg/ndb_pkg.sv {root}/rtl/if/ndb_esc_if.sv {root}/rtl/if/ndb_hist_if.sv {root}/rtl/if/ndb_esc_rd_if.sv {root}/rtl/common/ndb_crc_xor_tree.sv {root}/rtl/common/ndb_crc32c_word.sv {root}/rtl/esc/ndb_esc_ring.sv {root}/formal/eqy/ndb_ram_sp_free.sv {root}/rtl/esc/ndb_escalation.sv {mutant} {root}/formal/eqy/ndb_escalation_miter.sv
prep -top ndb_escalation_miter
