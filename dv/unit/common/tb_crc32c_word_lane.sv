// One word CRC instance against the bit-serial reference

module tb_crc32c_word_lane #(
    parameter int DATA_W = 256,
    parameter int STAGES = 1,
    parameter int WORDS  = 400
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    output logic done,
    output int   errors
);

  import ndb_tb_crc_pkg::*;

  localparam int Bytes = DATA_W / 8;

  logic              in_valid;
  logic [DATA_W-1:0] in_data;
  logic              out_valid;
  logic [      31:0] out_crc;
  logic [      31:0] expected  [$];
  int                checked;

  ndb_crc32c_word #(
      .DATA_W(DATA_W),
      .STAGES(STAGES)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_crc  (out_crc)
  );

  function automatic logic [31:0] word_crc(logic [DATA_W-1:0] word);
    return crc32c_word(crc_word_t'(word), Bytes);
  endfunction

  // Drive random words with random gaps, on the falling edge
  initial begin
    process::self().srandom(seed + DATA_W * 8 + STAGES);
    in_valid = 1'b0;
    in_data  = '0;
    done     = 1'b0;
    @(posedge clk iff rst_n);
    for (int w = 0; w < WORDS; w++) begin
      @(negedge clk);
      for (int k = 0; k < DATA_W; k += 32) in_data[k+:32] = $urandom;
      case (w)
        0: in_data = '0;
        1: in_data = '1;
        default: ;
      endcase
      in_valid = ($urandom_range(0, 3) != 0);
      if (in_valid) expected.push_back(word_crc(in_data));
      else w--;
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (STAGES + 2) @(posedge clk);
    if (expected.size() != 0) begin
      $error("word CRC %0d/%0d: %0d results missing", DATA_W, STAGES, expected.size());
      errors++;
    end
    $display("word CRC DATA_W=%0d STAGES=%0d: %0d words checked", DATA_W, STAGES, checked);
    done = 1'b1;
  end

  // Compare every result in order
  initial errors = 0;
  initial checked = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("word CRC %0d/%0d: result with no word", DATA_W, STAGES);
        errors++;
      end else begin
        automatic logic [31:0] want = expected.pop_front();
        if (out_crc !== want) begin
          $error("word CRC %0d/%0d: got %08h, expected %08h", DATA_W, STAGES, out_crc, want);
          errors++;
        end
        checked++;
      end
    end
  end

endmodule
