// Layer syndrome and flip accumulator

module ndb_dec_syndrome #(
    parameter int LANES = 256,
    parameter int TAG_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             in_valid,
    input  logic             in_first,
    input  logic             in_last,
    input  logic [LANES-1:0] in_hd,
    input  logic [LANES-1:0] in_flip,
    input  logic [TAG_W-1:0] in_tag,
    output logic             synd_valid,
    output logic [LANES-1:0] synd_vector,
    output logic [TAG_W-1:0] synd_tag,
    output logic             out_valid,
    output logic             out_zero,
    output logic             out_flip,
    output logic [TAG_W-1:0] out_tag
);

  logic [LANES-1:0] parity_q;
  logic             flip_q;
  logic [LANES-1:0] parity_next;
  logic             flip_next;
  logic             layer_flip_q;

  // Fold each column of the layer into the lane parities
  assign parity_next = (in_first ? '0 : parity_q) ^ in_hd;
  assign flip_next   = (in_first ? 1'b0 : flip_q) | (|in_flip);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      parity_q <= parity_next;
      flip_q   <= flip_next;
    end
  end

  // Capture the layer syndrome at its last column
  always_ff @(posedge clk) begin
    if (!rst_n || flush) synd_valid <= 1'b0;
    else synd_valid <= in_valid && in_last;
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_last) begin
      synd_vector  <= parity_next;
      layer_flip_q <= flip_next;
      synd_tag     <= in_tag;
    end
  end

  // Test the syndrome for zero
  always_ff @(posedge clk) begin
    if (!rst_n || flush) out_valid <= 1'b0;
    else out_valid <= synd_valid;
  end

  always_ff @(posedge clk) begin
    if (synd_valid) begin
      out_zero <= ~|synd_vector;
      out_flip <= layer_flip_q;
      out_tag  <= synd_tag;
    end
  end

endmodule
