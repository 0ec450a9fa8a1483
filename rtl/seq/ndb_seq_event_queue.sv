// Sequencer event arbiter
module ndb_seq_event_queue
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       [EVENT_SOURCES-1:0] in_valid,
    input  seq_event_t [EVENT_SOURCES-1:0] in_event,
    output logic       [EVENT_SOURCES-1:0] in_ready,

    // One event a cycle into the job table pipeline
    output logic       out_valid,
    output seq_event_t out_event
);

  logic       [EVENT_SOURCES-1:0] grant;
  logic                           any_request;
  seq_event_t                     selected;

  assign any_request = (in_valid != '0);

  // Take turns among the sources, the pipeline never stalls
  ndb_arb_rr #(
      .N(EVENT_SOURCES)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (in_valid),
      .accept(any_request),
      .grant (grant)
  );

  assign in_ready = rst_n ? grant : '0;

  // Select the winner
  always_comb begin
    selected = '0;
    for (int i = 0; i < EVENT_SOURCES; i++) begin
      if (grant[i]) selected = selected | in_event[i];
    end
  end

  // Register the event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= any_request;
    end
  end

  always_ff @(posedge clk) begin
    if (any_request) out_event <= selected;
  end

endmodule
