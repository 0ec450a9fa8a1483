pkg/ndb_pkg.sv
pkg/ndb_code_pkg.sv
if/ndb_rd_ctx_if.sv
if/ndb_pbuf_rd_if.sv
if/ndb_map_if.sv
if/ndb_llr_wr_if.sv
if/ndb_llr_rd_if.sv
if/ndb_hd_wr_if.sv
if/ndb_hd_rd_if.sv
if/ndb_dec_if.sv
if/ndb_dec_req_if.sv
if/ndb_chk_if.sv
if/ndb_out_if.sv
if/ndb_esc_if.sv
if/ndb_hist_if.sv
if/ndb_tbl_if.sv
if/ndb_refit_if.sv
if/ndb_esc_rd_if.sv
if/ndb_est_if.sv
if/ndb_retry_if.sv
if/ndb_rb_if.sv
-F common/common.f
-F ingress/ingress.f
-F mapper/mapper.f
-F sched/sched.f
-F core/core.f
-F seq/seq.f
-F checker/checker.f
-F writer/writer.f
-F regs/regs.f
-F esc/esc.f
-F rebuild/rebuild.f
-F est/est.f
top/ndb_top.sv
