// Round-robin and age-ordered arbiters against reference models

module tb_ndb_arb;

  localparam int N = 6;
  localparam int Cycles = 20000;
  localparam int WatchdogCycles = Cycles + 1000;

  logic clk;
  int unsigned cycle;
  logic rst_n = 1'b0;
  int seed = 1;

  logic [N-1:0] rr_req;
  logic rr_accept;
  logic [N-1:0] rr_grant;
  logic [N-1:0] age_req;
  logic [N-1:0] age_grantable;
  logic age_strict;
  logic age_accept;
  logic [N-1:0] age_grant;

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  ndb_arb_rr #(
      .N(N)
  ) u_rr (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (rr_req),
      .accept(rr_accept),
      .grant (rr_grant)
  );

  ndb_arb_age #(
      .N(N)
  ) u_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (age_req),
      .grantable(age_grantable),
      .strict   (age_strict),
      .accept   (age_accept),
      .grant    (age_grant)
  );

  // Round robin: scan from the one after the last accepted winner
  function automatic logic [N-1:0] rr_expected(logic [N-1:0] req, int last);
    for (int k = 1; k <= N; k++) begin
      int i = (last + k) % N;
      if (req[i]) return N'(1) << i;
    end
    return '0;
  endfunction

  // Age order: the later a requester was last idle or served, the younger;
  // equal times go by index
  function automatic bit is_older(int i, int j, int stamp[N]);
    return (stamp[i] < stamp[j]) || (stamp[i] == stamp[j] && i < j);
  endfunction

  function automatic logic [N-1:0] age_expected(logic [N-1:0] req, logic [N-1:0] grantable,
                                                bit strict, int stamp[N]);
    int best = -1;
    logic [N-1:0] pool = strict ? req : (req & grantable);
    for (int i = 0; i < N; i++) begin
      if (pool[i] && (best < 0 || is_older(i, best, stamp))) best = i;
    end
    if (best < 0 || !grantable[best]) return '0;
    return N'(1) << best;
  endfunction

  task automatic compare(string what, logic [N-1:0] got, logic [N-1:0] want);
    if (got !== want) begin
      harness.fail($sformatf("%s: grant %b, expected %b", what, got, want));
    end
  endtask

  initial begin
    automatic int rr_last = N - 1;
    int stamp[N];
    automatic int rr_grants = 0;
    automatic int age_grants = 0;
    automatic int strict_holds = 0;
    logic [N-1:0] rr_want;
    logic [N-1:0] age_want;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_ndb_arb: seed %0d", seed);
    foreach (stamp[i]) stamp[i] = -1;
    rr_req        = '0;
    rr_accept     = 1'b0;
    age_req       = '0;
    age_grantable = '0;
    age_strict    = 1'b0;
    age_accept    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int t = 0; t < Cycles; t++) begin
      // Raise new requests; held ones stay up until served
      for (int i = 0; i < N; i++) begin
        if (!rr_req[i] && $urandom_range(0, 3) == 0) rr_req[i] = 1'b1;
        if (!age_req[i] && $urandom_range(0, 5) == 0) age_req[i] = 1'b1;
        age_grantable[i] = ($urandom_range(0, 2) != 0);
      end
      if (t % 500 == 0) age_strict = !age_strict;
      #1;

      // Check the grants and pick the accepts
      rr_want = rr_expected(rr_req, rr_last);
      compare("round robin", rr_grant, rr_want);
      age_want = age_expected(age_req, age_grantable, age_strict, stamp);
      compare(age_strict ? "age, strict" : "age", age_grant, age_want);
      if (age_strict && age_req != '0 && age_want == '0) strict_holds++;
      rr_accept  = (rr_want != '0) && ($urandom_range(0, 3) != 0);
      age_accept = (age_want != '0) && ($urandom_range(0, 3) != 0);

      // Advance the models at the clock edge
      @(posedge clk);
      if (rr_accept) begin
        rr_grants++;
        for (int i = 0; i < N; i++) if (rr_want[i]) rr_last = i;
      end
      for (int i = 0; i < N; i++) begin
        if (!age_req[i] || (age_accept && age_want[i])) stamp[i] = t;
      end
      if (age_accept) age_grants++;
      @(negedge clk);

      // A served requester may ask again at once
      if (rr_accept) rr_req = rr_req & ~(($urandom_range(0, 2) == 0) ? '0 : rr_want);
      if (age_accept) age_req = age_req & ~(($urandom_range(0, 2) == 0) ? '0 : age_want);
      rr_accept  = 1'b0;
      age_accept = 1'b0;
    end

    $display("%0d round-robin grants, %0d age grants, %0d cycles held back in strict order",
             rr_grants, age_grants, strict_holds);
    if (rr_grants == 0 || age_grants == 0 || strict_holds == 0) begin
      harness.fail("traffic did not reach every case");
    end
    harness.finish("mismatches");
  end

endmodule
