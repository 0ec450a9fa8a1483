// Rebuild buffer read fault injection

// Deliberate fault injection for the rebuild buffer error test. Once armed it
// flips bit 0 of the CRC of one word read from the rebuild buffer, on one of
// two read paths: the checker's read of the rebuilt codeword (chk_buf_if in
// ndb_top), or the XOR engine's read of the buffer while it combines the
// member whose pass on the bank port (rb_hd_if) starts with the armed first
// word. The force is placed at the falling edge before the word is sampled
// and released at the next falling edge.
module tb_rb_buffer_fault (
    input logic clk
);
  import ndb_top_rebuild_tests_pkg::*;

  ndb_pkg::crc_t crc_flipped;
  bit            forced_check = 0;
  bit            forced_xor = 0;
  bit            in_pass = 0;
  bit            read_due = 0;
  int unsigned   reads = 0;

  always @(negedge clk) begin
    // Release the flipped word after its one cycle
    if (forced_check) begin
      release tb_top.dut.chk_buf_if.rsp_crc;
      forced_check = 0;
    end
    if (forced_xor) begin
      release tb_top.dut.u_rebuild.u_buffer.xor_rd_crc;
      forced_xor = 0;
    end
    if (!buffer_fault.armed) begin
      in_pass = 0;
      reads   = 0;
    end

    // Count the checker's reads of the buffer
    if (buffer_fault.armed && buffer_fault.on_check &&
        tb_top.dut.chk_buf_if.rsp_valid === 1'b1) begin
      if (reads == buffer_fault.index) begin
        buffer_fault.word_seen = tb_top.dut.chk_buf_if.rsp_data;
        crc_flipped = tb_top.dut.chk_buf_if.rsp_crc ^ ndb_pkg::crc_t'(1);
        force tb_top.dut.chk_buf_if.rsp_crc = crc_flipped;
        forced_check = 1;
        buffer_fault.armed = 0;
        buffer_fault.hits++;
        buffer_fault.hit_cycle = $time;
        $display("[%0t] tb_rb_buffer_fault: CRC bit 0 flipped on the checker's read %0d", $time,
                 reads);
      end
      reads++;
    end

    // Find the chosen member's pass, then count the buffer reads of its XOR
    if (buffer_fault.armed && !buffer_fault.on_check) begin
      if (!in_pass && tb_top.dut.rb_hd_if.rsp_valid === 1'b1 &&
          tb_top.dut.rb_hd_if.rsp_data == buffer_fault.first_word) begin
        in_pass = 1;
        reads   = 0;
      end
      if (in_pass && read_due) begin
        if (reads == buffer_fault.index) begin
          buffer_fault.word_seen = tb_top.dut.u_rebuild.u_buffer.xor_rd_data;
          crc_flipped = tb_top.dut.u_rebuild.u_buffer.xor_rd_crc ^ ndb_pkg::crc_t'(1);
          force tb_top.dut.u_rebuild.u_buffer.xor_rd_crc = crc_flipped;
          forced_xor = 1;
          in_pass = 0;
          buffer_fault.armed = 0;
          buffer_fault.hits++;
          buffer_fault.hit_cycle = $time;
          $display("[%0t] tb_rb_buffer_fault: CRC bit 0 flipped on buffer read %0d of the XOR",
                   $time, reads);
        end
        reads++;
      end
    end

    // Buffer read data follows its read by one cycle
    read_due = (tb_top.dut.u_rebuild.u_buffer.xor_rd_en === 1'b1);
  end

endmodule
