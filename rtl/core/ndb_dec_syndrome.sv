// Layer syndrome and flip accumulator

module ndb_dec_syndrome #(
    parameter int LANES = 256,
    parameter int TAG_W = 1,
    parameter bit FLIPS = 1'b1,
    parameter bit TAGS  = 1'b1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             in_valid,
    input  logic             in_first,
    input  logic             in_last,
    input  logic [LANES-1:0] in_hd,
    /* verilator lint_off UNUSEDSIGNAL */
    // Flips and tags are left unused when FLIPS or TAGS is clear
    input  logic [LANES-1:0] in_flip,
    input  logic [TAG_W-1:0] in_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             synd_valid,
    output logic [LANES-1:0] synd_vector,
    output logic [TAG_W-1:0] synd_tag,
    output logic             out_valid,
    output logic             out_zero,
    output logic             out_flip,
    output logic [TAG_W-1:0] out_tag
);

  logic [LANES-1:0] parity_q;
  logic [LANES-1:0] parity_next;

  // Fold each column of the layer into the lane parities
  assign parity_next = (in_first ? '0 : parity_q) ^ in_hd;

  always_ff @(posedge clk) begin
    if (in_valid) parity_q <= parity_next;
  end

  // Capture the layer syndrome at its last column
  always_ff @(posedge clk) begin
    if (!rst_n || flush) synd_valid <= 1'b0;
    else synd_valid <= in_valid && in_last;
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_last) synd_vector <= parity_next;
  end

  // Test the syndrome for zero
  always_ff @(posedge clk) begin
    if (!rst_n || flush) out_valid <= 1'b0;
    else out_valid <= synd_valid;
  end

  always_ff @(posedge clk) begin
    if (synd_valid) out_zero <= ~|synd_vector;
  end

  // Note whether any hard decision of the layer changed
  if (FLIPS) begin : g_flips
    logic flip_q;
    logic flip_next;
    logic layer_flip_q;

    assign flip_next = (in_first ? 1'b0 : flip_q) | (|in_flip);

    always_ff @(posedge clk) begin
      if (in_valid) flip_q <= flip_next;
    end

    always_ff @(posedge clk) begin
      if (in_valid && in_last) layer_flip_q <= flip_next;
    end

    always_ff @(posedge clk) begin
      if (synd_valid) out_flip <= layer_flip_q;
    end
  end else begin : g_no_flips
    assign out_flip = 1'b0;
  end

  // Carry the tag of the layer beside its syndrome
  if (TAGS) begin : g_tags
    always_ff @(posedge clk) begin
      if (in_valid && in_last) synd_tag <= in_tag;
    end

    always_ff @(posedge clk) begin
      if (synd_valid) out_tag <= synd_tag;
    end
  end else begin : g_no_tags
    assign synd_tag = '0;
    assign out_tag  = '0;
  end

endmodule
