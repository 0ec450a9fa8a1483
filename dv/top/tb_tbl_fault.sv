// Shadow LLR table fault injection

// Deliberate fault injection for the LLR table CRC tests: a test calls
// tb_tbl_fault_pkg::flip_shadow(wide, index), which flips one stored bit of
// short shadow table t (wide = 0) or wide shadow table w (wide = 1) in the
// mapper of tb_top.dut and returns once the bit is flipped. The bit is entry
// 0's lowest bit unless the test names another one (bit_index, below the
// stored word's width of entries and CRC). The flip stays until the word is
// written again, by the register path or the reset walk.
package tb_tbl_fault_pkg;

  typedef struct {
    bit          armed;
    bit          wide;
    int unsigned index;
    int unsigned bit_index;
    int unsigned flips;
  } tbl_fault_t;

  tbl_fault_t tbl_fault;

  // Arm the injector and wait for its flip at the next falling edge
  task automatic flip_shadow(input bit wide, input int unsigned index,
                             input int unsigned bit_index = 0);
    tbl_fault.wide      = wide;
    tbl_fault.index     = index;
    tbl_fault.bit_index = bit_index;
    tbl_fault.armed     = 1;
    wait (tbl_fault.armed == 0);
  endtask

endpackage

module tb_tbl_fault (
    input logic clk
);
  import ndb_pkg::*;
  import tb_tbl_fault_pkg::*;

  localparam int unsigned ShortWordW = SHORT_TABLE_ENTRIES * LLR_W + CRC_W;
  localparam int unsigned WideWordW = LLR_TABLE_ENTRIES * LLR_W + CRC_W;

  // Flip the bit in the shadow RAM's own array
  task automatic flip_now(input bit wide, input int unsigned index, input int unsigned bit_index);
    int unsigned tables;
    int unsigned width;
    tables = wide ? tb_top.dut.u_llr_mapper.u_tables.WideTables
                  : tb_top.dut.u_llr_mapper.u_tables.ShortTables;
    width = wide ? WideWordW : ShortWordW;
    if (index >= tables || bit_index >= width) begin
      $error("tb_tbl_fault: no bit %0d in %s table %0d", bit_index, wide ? "wide" : "short", index);
      return;
    end
    if (wide) begin
      tb_top.dut.u_llr_mapper.u_tables.u_shadow_wide.g_flop.mem[index][bit_index] =
          !tb_top.dut.u_llr_mapper.u_tables.u_shadow_wide.g_flop.mem[index][bit_index];
    end else begin
      tb_top.dut.u_llr_mapper.u_tables.u_shadow_short.g_flop.mem[index][bit_index] =
          !tb_top.dut.u_llr_mapper.u_tables.u_shadow_short.g_flop.mem[index][bit_index];
    end
    tbl_fault.flips++;
    $display("[%0t] tb_tbl_fault: bit %0d of %s shadow table %0d flipped", $time, bit_index,
             wide ? "wide" : "short", index);
  endtask

  // Serve a request between clock edges, away from the RAM's own writes
  always @(negedge clk) begin
    if (tbl_fault.armed) begin
      flip_now(tbl_fault.wide, tbl_fault.index, tbl_fault.bit_index);
      tbl_fault.armed = 0;
    end
  end

endmodule
