// Age-ordered arbiter

// The recovery sequencer grants read contexts and plane buffers with strict
// held high, so a waiting request for several buffers holds back younger
// requests for fewer until enough are free.
module ndb_arb_age #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic [N-1:0] grantable,
    input  logic         strict,
    input  logic         accept,
    output logic [N-1:0] grant
);

  // Row i, column j set when requester i is older than j, upper half only
  logic [N-1:0] older_q[N];
  logic [N-1:0] older[N];
  logic [N-1:0] renew;
  logic [N-1:0] candidate;
  logic [N-1:0] oldest_request;
  logic [N-1:0] oldest_candidate;

  // Mirror the upper half into a full matrix
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i < j) older[i][j] = older_q[i][j];
        else if (i > j) older[i][j] = !older_q[j][i];
        else older[i][j] = 1'b0;
      end
    end
  end

  // Find the oldest requester, and the oldest grantable one
  assign candidate = req & grantable;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic beaten_request;
      logic beaten_candidate;
      beaten_request   = 1'b0;
      beaten_candidate = 1'b0;
      for (int j = 0; j < N; j++) begin
        beaten_request   = beaten_request | (req[j] & older[j][i]);
        beaten_candidate = beaten_candidate | (candidate[j] & older[j][i]);
      end
      oldest_request[i]   = req[i] & !beaten_request;
      oldest_candidate[i] = candidate[i] & !beaten_candidate;
    end
  end

  assign grant = strict ? (oldest_request & grantable) : oldest_candidate;

  // A requester that is idle or has just been served becomes the youngest.
  // Several at once keep index order among themselves.
  assign renew = ~req | (accept ? grant : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) older_q[i] <= '0;
      for (int i = 0; i < N; i++) begin
        for (int j = i + 1; j < N; j++) older_q[i][j] <= 1'b1;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        for (int j = i + 1; j < N; j++) begin
          if (renew[i] && renew[j]) older_q[i][j] <= 1'b1;
          else if (renew[i]) older_q[i][j] <= 1'b0;
          else if (renew[j]) older_q[i][j] <= 1'b1;
        end
      end
    end
  end

endmodule
