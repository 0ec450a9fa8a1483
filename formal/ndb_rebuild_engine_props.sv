// Rebuild engine proof properties

module ndb_rebuild_engine_props #(
    parameter  int unsigned NUM_DIES  = 4,
    localparam int unsigned FlightW   = $clog2(NUM_DIES + 1),
    localparam int unsigned DieIndexW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 active,
    input logic                 combine_valid,
    input logic [DieIndexW-1:0] combine_die,
    input logic [ NUM_DIES-1:0] combined,
    input logic                 mrd_fire,
    input logic [  FlightW-1:0] in_flight,
    input logic                 done_fire
);

  // Check what the owner proof assumes of the engine
  always_comb begin
    if (rst_n) begin
      if (combine_valid && active) p_member_once : assert (!combined[combine_die]);
      if (mrd_fire) p_read_active : assert (active && (int'(in_flight) < NUM_DIES));
      if (done_fire) p_done_settled : assert (active && (in_flight == '0) && !mrd_fire);
    end
  end

endmodule

bind ndb_rebuild ndb_rebuild_engine_props #(
    .NUM_DIES(NUM_DIES)
) u_engine_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .active       (active),
    .combine_valid(combine_valid),
    .combine_die  (pass_die_q),
    .combined     (combined),
    .mrd_fire     (mrd_fire),
    .in_flight    (in_flight),
    .done_fire    (done_fire)
);
