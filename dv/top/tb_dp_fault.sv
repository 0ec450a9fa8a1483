// Data-path RAM fault injection

// Deliberate fault injection for the data-path error test. A test sets
// tb_dp_fault_pkg::dp_fault.target, the word to hit (or every word) and
// holds armed high over exactly one falling edge, at which the bench flips
// bit 0 of that stored word in every RAM of the target. The job table target
// stays armed instead until the descriptor RAM's next write, and flips the
// word just written at the falling edge after it, then clears armed. A flip
// stays until the block writes the word again. Targets are the job table's
// descriptor RAM, the job history, the escalation ring, every plane buffer and
// every hard-decision bank.
package tb_dp_fault_pkg;

  typedef enum int {
    DP_JOB_TABLE,
    DP_HISTORY,
    DP_ESC_RING,
    DP_PLANE_BUFFER,
    DP_HD_BANK
  } dp_target_e;

  typedef struct {
    bit          armed;
    dp_target_e  target;
    bit          every_word;
    int unsigned word;
    int unsigned flips;
  } dp_fault_t;

  dp_fault_t dp_fault;

  // Payload bytes of one hard-decision bank word, set by the bench
  int unsigned hd_word_bytes;

endpackage

module tb_dp_fault #(
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_PLANE_BUFS = 16
) (
    input logic clk
);
  import tb_dp_fault_pkg::*;

  // Flip bit 0 of the chosen words of one RAM array
  `define TB_DP_FLIP(MEM) \
    for (int unsigned w = 0; w < $size(MEM); w++) begin \
      if (dp_fault.every_word || w == dp_fault.word) begin \
        MEM[w][0] = !MEM[w][0]; \
        dp_fault.flips++; \
      end \
    end

  // Descriptor write of the edge just taken
  bit          desc_written = 0;
  int unsigned desc_address = 0;
  always @(posedge clk) begin
    desc_written = (tb_top.dut.u_sequencer.u_table.u_desc_ram.we === 1'b1);
    desc_address = int'(tb_top.dut.u_sequencer.u_table.u_desc_ram.waddr);
  end

  always @(negedge clk) begin
    if (dp_fault.armed && dp_fault.target == DP_JOB_TABLE && desc_written) begin
      tb_top.dut.u_sequencer.u_table.u_desc_ram.g_flop.mem[desc_address][0] =
          !tb_top.dut.u_sequencer.u_table.u_desc_ram.g_flop.mem[desc_address][0];
      dp_fault.flips++;
      dp_fault.armed = 0;
      $display("[%0t] tb_dp_fault: descriptor word %0d flipped after its write", $time,
               desc_address);
    end else if (dp_fault.armed && dp_fault.target != DP_JOB_TABLE) begin
      case (dp_fault.target)
        DP_HISTORY: begin
          `TB_DP_FLIP(tb_top.dut.u_dec_sched.u_history.u_ram.g_flop.mem)
        end
        DP_ESC_RING: begin
          `TB_DP_FLIP(tb_top.dut.u_escalation.u_ring.u_ram.g_flop.mem)
        end
        default: ;
      endcase
      $display("[%0t] tb_dp_fault: bit 0 flipped in target %0d", $time, dp_fault.target);
    end
  end

  // Every plane buffer, one generate block each
  for (genvar buffer = 0; buffer < NUM_PLANE_BUFS; buffer++) begin : g_plane_buffer
    always @(negedge clk) begin
      if (dp_fault.armed && dp_fault.target == DP_PLANE_BUFFER) begin
        `TB_DP_FLIP(tb_top.dut.u_ingress.u_pbuf.g_buf[buffer].u_ram.g_flop.mem)
      end
    end
  end

  // Every hard-decision bank, two per core
  for (genvar bank = 0; bank < 2 * NUM_CORES; bank++) begin : g_hd_bank
    always @(negedge clk) begin
      if (dp_fault.armed && dp_fault.target == DP_HD_BANK) begin
        `TB_DP_FLIP(tb_top.dut.u_dec_sched.u_hd_banks.g_bank[bank].u_ram.g_flop.mem)
      end
    end
  end

  // A bank word holds its payload bytes and a CRC-32C
  initial
    hd_word_bytes = ($bits(tb_top.dut.u_dec_sched.u_hd_banks.g_bank[0].u_ram.g_flop.mem[0]) - 32) / 8;

  `undef TB_DP_FLIP

endmodule
