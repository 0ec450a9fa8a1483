../../../rtl/common/ndb_arb_rr.sv
../../../rtl/common/ndb_arb_age.sv
../../../rtl/common/ndb_arb_rr_checker.sv
../../../rtl/common/ndb_arb_age_checker.sv
../../models/ndb_tb_harness.sv
tb_ndb_arb.sv
