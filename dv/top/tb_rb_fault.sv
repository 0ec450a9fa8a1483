// Rebuild bank read fault injection

// Deliberate fault injection for the rebuild resume test. It watches the
// response side of the top's rebuild bank read port (rb_hd_if, between the
// scheduler's hard-decision banks and the rebuild engine) and, once armed,
// flips bit 0 of rsp_crc for exactly one response cycle: the word at the
// armed index of the pass that starts with the armed first word. The force
// is placed at the falling edge before the response is sampled and released
// at the next falling edge.
module tb_rb_fault (
    input logic clk
);
  import ndb_top_rebuild_tests_pkg::*;

  ndb_pkg::crc_t crc_flipped;
  bit            forced = 0;
  bit            in_pass = 0;
  int unsigned   pass_words = 0;

  always @(negedge clk) begin
    // Release the flipped word after its one cycle
    if (forced) begin
      release tb_top.dut.rb_hd_if.rsp_crc;
      forced = 0;
    end

    // Find the chosen member's pass, then count its responses
    if (hd_fault.armed && tb_top.dut.rb_hd_if.rsp_valid === 1'b1) begin
      if (!in_pass && tb_top.dut.rb_hd_if.rsp_data == hd_fault.first_word) begin
        in_pass = 1;
        pass_words = 0;
      end
      if (in_pass) begin
        if (pass_words == hd_fault.index) begin
          hd_fault.word_matched = (tb_top.dut.rb_hd_if.rsp_data == hd_fault.target_word);
          crc_flipped = tb_top.dut.rb_hd_if.rsp_crc ^ ndb_pkg::crc_t'(1);
          force tb_top.dut.rb_hd_if.rsp_crc = crc_flipped;
          forced = 1;
          in_pass = 0;
          hd_fault.armed = 0;
          hd_fault.hits++;
          hd_fault.hit_cycle = $time;
          $display("[%0t] tb_rb_fault: rsp_crc bit 0 flipped on word %0d of the chosen pass",
                   $time, pass_words);
        end
        pass_words++;
      end
    end
  end

endmodule
