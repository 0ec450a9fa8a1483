// Estimator choice cover points

module ndb_est_stats_cover
  import ndb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s2_valid_q,
    input logic [       KIND_W-1:0] s2_kind_q,
    input logic [              1:0] s2_side_q,
    input logic [RETRY_ENTRIES-1:1] s2_untried_q,
    input logic [RETRY_ENTRIES-1:1] s2_below_q,
    input logic [RETRY_ENTRIES-1:1] s2_above_q,
    input logic [RETRY_INDEX_W-1:0] s2_pick
);

  localparam logic [1:0] SideBelow = 2'd1;
  localparam logic [1:0] SideAbove = 2'd2;

  logic [RETRY_ENTRIES-1:1] side_mask;
  logic [RETRY_ENTRIES-1:1] equal;
  logic [RETRY_ENTRIES-1:1] before_pick;
  logic                     qlc_kind;

  // Entries of the asked side, those of equal key and those ahead of the pick
  always_comb begin
    side_mask = (s2_side_q == SideBelow) ? s2_below_q : s2_above_q;
    equal     = s2_untried_q & ~s2_below_q & ~s2_above_q;
    for (int e = 1; e < RETRY_ENTRIES; e++) before_pick[e] = (RETRY_INDEX_W'(e) < s2_pick);
  end

  assign qlc_kind = (int'(s2_kind_q) >= PAGE_TYPES) && (int'(s2_kind_q) < PAGE_KINDS);

  // Retry taken below the last key
  cov_choice_below :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && (s2_side_q == SideBelow) && (s2_below_q != '0));

  // Retry taken above the last key
  cov_choice_above :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && (s2_side_q == SideAbove) && (s2_above_q != '0));

  // Side asked for but empty, first untried entry taken
  cov_choice_fallback :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && ((s2_side_q == SideBelow) || (s2_side_q == SideAbove)) && (side_mask == '0)
      && (s2_untried_q != '0));

  // Untried entry of equal key passed over for a later one of the side
  cov_choice_equal_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && ((s2_side_q == SideBelow) || (s2_side_q == SideAbove)) && (side_mask != '0)
      && ((equal & before_pick) != '0));

  // The same choices on a QLC page kind
  cov_choice_below_qlc :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && qlc_kind && (s2_side_q == SideBelow) && (s2_below_q != '0));

  cov_choice_above_qlc :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && qlc_kind && (s2_side_q == SideAbove) && (s2_above_q != '0));

  cov_choice_fallback_qlc :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && qlc_kind && ((s2_side_q == SideBelow) || (s2_side_q == SideAbove))
      && (side_mask == '0) && (s2_untried_q != '0));

  cov_choice_equal_passed_qlc :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && qlc_kind && ((s2_side_q == SideBelow) || (s2_side_q == SideAbove))
      && (side_mask != '0) && ((equal & before_pick) != '0));

endmodule
