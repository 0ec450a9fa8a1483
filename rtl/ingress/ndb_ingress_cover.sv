// Ingress cover points

module ndb_ingress_cover
  import ndb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       evt_valid,
    input logic         [LEVEL_W-1:0] evt_level,
    input xfer_status_e               evt_status
);

  localparam logic [LEVEL_W-1:0] TopLevel = LEVEL_W'(MAX_LEVELS - 1);

  // Third soft plane stored by a four-level round
  cov_ingress_level3_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == TopLevel) && (evt_status == XFER_OK));

  // Third soft plane sent to a shorter round, which fails it
  cov_ingress_level3_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == TopLevel) && (evt_status == XFER_LEVEL_ERR));

endmodule
