# Rebuild engine with two job slots and three dies: each member combined at
# most once, member reads only during an active rebuild and the end only with
# every read settled, which the owner proof assumes. The buffer RAM, the XOR
# engine's CRC compare results, word addresses and pipeline valid flags are
# cut to free values. That only adds behavior, so the proof holds for any
# data, any CRC outcome and passes of any length. At four dies PDR did not
# decide within ten minutes.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G NUM_JOBS=2 -G NUM_DIES=3 --top ndb_rebuild_formal ndb_pkg.sv ndb_hd_rd_if.sv ndb_rb_if.sv ndb_crc_xor_tree.sv ndb_crc32c_word.sv ndb_ram_macro_pkg.sv ndb_ram_sp_macro_blackbox.sv ndb_ram_sp.sv ndb_fifo.sv ndb_arb_rr.sv ndb_rebuild_owner.sv ndb_rebuild_xor.sv ndb_rebuild_buffer.sv ndb_rebuild.sv ndb_rebuild_engine_props.sv ndb_rebuild_formal.sv
prep -top ndb_rebuild_formal
flatten
cutpoint ndb_rebuild_formal/c:u_engine.u_buffer.*
cutpoint ndb_rebuild_formal/w:u_engine.u_xor.write_bank_ok_q ndb_rebuild_formal/w:u_engine.u_xor.write_buf_ok_q
cutpoint ndb_rebuild_formal/w:u_engine.resume_q* ndb_rebuild_formal/w:u_engine.u_xor.next_addr_q ndb_rebuild_formal/w:u_engine.u_xor.read_addr_q ndb_rebuild_formal/w:u_engine.u_xor.answer_addr_q ndb_rebuild_formal/w:u_engine.u_xor.check_in_q ndb_rebuild_formal/w:u_engine.u_xor.check_pipe_q* ndb_rebuild_formal/w:u_engine.u_xor.write_addr_q ndb_rebuild_formal/w:u_engine.u_xor.error_addr_q
cutpoint ndb_rebuild_formal/w:u_engine.u_owner.wait_head
cutpoint ndb_rebuild_formal/w:u_engine.u_xor.read_valid_q ndb_rebuild_formal/w:u_engine.u_xor.answer_valid_q ndb_rebuild_formal/w:u_engine.u_xor.check_in_valid_q ndb_rebuild_formal/w:u_engine.u_xor.check_valid_q* ndb_rebuild_formal/w:u_engine.u_xor.write_valid_q
opt_clean

[files]
../rtl/pkg/ndb_pkg.sv
../rtl/if/ndb_hd_rd_if.sv
../rtl/if/ndb_rb_if.sv
../rtl/common/ndb_crc_xor_tree.sv
../rtl/common/ndb_crc32c_word.sv
../rtl/common/ndb_ram_macro_pkg.sv
ndb_ram_sp_macro_blackbox.sv
../rtl/common/ndb_ram_sp.sv
../rtl/common/ndb_fifo.sv
../rtl/common/ndb_arb_rr.sv
../rtl/rebuild/ndb_rebuild_owner.sv
../rtl/rebuild/ndb_rebuild_xor.sv
../rtl/rebuild/ndb_rebuild_buffer.sv
../rtl/rebuild/ndb_rebuild.sv
ndb_rebuild_engine_props.sv
ndb_rebuild_formal.sv
