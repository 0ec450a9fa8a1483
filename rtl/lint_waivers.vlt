`verilator_config

// Lint waivers, each with its reason above it

// The packages hold constants for every unit, the testbench and the register
// header, so one build need not read all of them
lint_off -rule UNUSEDPARAM -file "*pkg/ndb_*pkg.sv"

// The round number travels with a decode request so that the sequencer's
// testbench can match it, and no unit needs the hard plane's zeros count,
// because the ingress takes the erased decision itself
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_dec_req_if.sv" -match "*'req_round'*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_rd_ctx_if.sv" -match "*'evt_zeros'*"

// The ingress keeps the end-of-transfer record one stage longer for its bound
// checker, which tracks the plane buffers under write from it
lint_off -rule UNUSEDSIGNAL -file "*ingress/ndb_ingress.sv" -match "*'rec4_*'*"

// Entry 0 starts every job and is never a retry, so its key on the retry
// table interface has no reader in the estimator
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_retry_if.sv" -match "*'keys'[9:0]*"

// The neighbor read's fields on the unit interfaces are driven to 0 and not
// yet read, because the units do not yet carry the neighbor read
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_tbl_if.sv" -match "*'req_nbr'*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_tbl_if.sv" -match "*'req_word'[2]*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_tbl_if.sv" -match "*'commit_nbr'*"
lint_off -rule UNUSEDSIGNAL -file "*esc/ndb_escalation.sv" -match "*'hold_data_q'[119:96]*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_map_if.sv" -match "*'cmd_pbuf'[23:16]*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_map_if.sv" -match "*'cmd_nbr'*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_pbuf_rd_if.sv" -match "*'rsp_data'[1535:1024]*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_pbuf_rd_if.sv" -match "*'rsp_crc'[191:128]*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_est_if.sv" -match "*'refit_pbuf'[23:16]*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_est_if.sv" -match "*'refit_nbr'*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_refit_if.sv" -match "*'nbr'*"
lint_off -rule UNUSEDSIGNAL -file "*if/ndb_refit_if.sv" -match "*'keep'*"
