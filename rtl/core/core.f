ndb_dec_core_pkg.sv
ndb_dec_sched_rom.sv
ndb_dec_sched_walk.sv
ndb_dec_rotator.sv
ndb_dec_cnu.sv
ndb_dec_syndrome.sv
ndb_dec_popcount.sv
ndb_dec_v2c_fifo.sv
ndb_dec_read_path.sv
ndb_dec_write_path.sv
ndb_dec_hd_out.sv
ndb_dec_llr_check.sv
ndb_dec_rd_seq.sv
ndb_dec_wr_seq.sv
ndb_dec_ctrl.sv
ndb_dec_core_trace.sv
ndb_dec_core.sv
