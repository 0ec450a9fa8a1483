// Ingress cover points

module ndb_ingress_cover
  import ndb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       open_valid,
    input ctx_id_t                    open_ctx,
    input logic                       evt_valid,
    input ctx_id_t                    evt_ctx,
    input logic         [LEVEL_W-1:0] evt_level,
    input xfer_status_e               evt_status,
    input logic                       evt_erased
);

  localparam logic [LEVEL_W-1:0] TopLevel = LEVEL_W'(MAX_LEVELS - 1);
  localparam logic [LEVEL_W-1:0] HardPlane = '0;
  localparam logic [LEVEL_W-1:0] NeighborPlane = LEVEL_W'(PLANE_NEIGHBOR);
  localparam logic [LEVEL_W-1:0] ParityPlane = LEVEL_W'(PLANE_PARITY);
  localparam logic [LEVEL_W-1:0] FirstFreeLevel = LEVEL_W'(MAX_PLANES);
  localparam logic [LEVEL_W-1:0] LastFreeLevel = '1;

  logic evt_ok;
  logic hard_stored_q    [2**CTX_ID_W];
  logic neighbor_stored_q[2**CTX_ID_W];

  assign evt_ok = evt_valid && (evt_status == XFER_OK);

  // Note which planes each round has stored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 2 ** CTX_ID_W; c++) begin
        hard_stored_q[c]     <= 1'b0;
        neighbor_stored_q[c] <= 1'b0;
      end
    end else begin
      if (evt_ok && (evt_level == HardPlane)) hard_stored_q[evt_ctx] <= 1'b1;
      if (evt_ok && (evt_level == NeighborPlane)) neighbor_stored_q[evt_ctx] <= 1'b1;
      if (open_valid) begin
        hard_stored_q[open_ctx]     <= 1'b0;
        neighbor_stored_q[open_ctx] <= 1'b0;
      end
    end
  end

  // Third soft plane stored by a four-level round
  cov_ingress_level3_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == TopLevel) && (evt_status == XFER_OK));

  // Third soft plane sent to a shorter round, which fails it
  cov_ingress_level3_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == TopLevel) && (evt_status == XFER_LEVEL_ERR));

  // Neighbor and parity planes sent to a round without them
  cov_ingress_neighbor_unasked :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == NeighborPlane) && (evt_status == XFER_LEVEL_ERR));

  cov_ingress_parity_unasked :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == ParityPlane) && (evt_status == XFER_LEVEL_ERR));

  // Planes 6 and 7, which belong to no round
  cov_ingress_plane6_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == FirstFreeLevel) && (evt_status == XFER_LEVEL_ERR));

  cov_ingress_plane7_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == LastFreeLevel) && (evt_status == XFER_LEVEL_ERR));

  // Neighbor and parity planes sent twice
  cov_ingress_neighbor_dup :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == NeighborPlane) && (evt_status == XFER_DUP_PLANE));

  cov_ingress_parity_dup :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == ParityPlane) && (evt_status == XFER_DUP_PLANE));

  // Neighbor and parity planes that fail their CRC
  cov_ingress_neighbor_crc :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == NeighborPlane) && (evt_status == XFER_CRC_ERR));

  cov_ingress_parity_crc :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_level == ParityPlane) && (evt_status == XFER_CRC_ERR));

  // Neighbor row erased
  cov_ingress_neighbor_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_ok && (evt_level == NeighborPlane) && evt_erased);

  // Neighbor read planes ahead of the hard plane, and parity ahead of neighbor
  cov_ingress_neighbor_before_hard :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_ok && (evt_level inside {NeighborPlane, ParityPlane}) && !hard_stored_q[evt_ctx]);

  cov_ingress_parity_before_neighbor :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_ok && (evt_level == ParityPlane) && !neighbor_stored_q[evt_ctx]);

endmodule
