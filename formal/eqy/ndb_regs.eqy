# Register block against a mutated copy of ndb_regs.sv ({mutant})

[gold]
read_slang --top ndb_regs_eqy {root}/rtl/pkg/ndb_pkg.sv {root}/rtl/if/ndb_tbl_if.sv {root}/rtl/if/ndb_esc_rd_if.sv {root}/rtl/if/ndb_retry_if.sv {root}/rtl/regs/ndb_regs_counter.sv {root}/rtl/regs/ndb_regs_retry.sv {root}/rtl/regs/ndb_regs_window.sv {root}/rtl/regs/ndb_regs.sv {root}/formal/eqy/ndb_regs_eqy.sv
prep -top ndb_regs_eqy
memory_map

[gate]
read_slang --top ndb_regs_eqy {root}/rtl/pkg/ndb_pkg.sv {root}/rtl/if/ndb_tbl_if.sv {root}/rtl/if/ndb_esc_rd_if.sv {root}/rtl/if/ndb_retry_if.sv {root}/rtl/regs/ndb_regs_counter.sv {root}/rtl/regs/ndb_regs_retry.sv {root}/rtl/regs/ndb_regs_window.sv {mutant} {root}/formal/eqy/ndb_regs_eqy.sv
prep -top ndb_regs_eqy
memory_map

[strategy sat]
use sat
depth 2
