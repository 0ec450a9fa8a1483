// Register counter preset

// Deliberate state injection for the counter saturation test. Traffic cannot
// carry a 32-bit counter to its top within a test, so a test sets
// tb_counter_fault_pkg::counter_fault.value and holds armed high over one
// falling edge, at which the bench overwrites the stored value of every event
// counter and every core counter in the register block of tb_top.dut. The
// block then counts on from that value as it would from any other.
package tb_counter_fault_pkg;

  typedef struct {
    bit          armed;
    bit [31:0]   value;
    int unsigned presets;
  } counter_fault_t;

  counter_fault_t counter_fault;

endpackage

module tb_counter_fault #(
    parameter int unsigned NUM_CORES = 2
) (
    input logic clk
);
  import tb_counter_fault_pkg::*;

  // Event counters from JOBS_ACCEPTED to REFIT_SKIPS, then two per core
  localparam int unsigned EventCounters = 16;
  localparam int unsigned Counters = EventCounters + 2 * NUM_CORES;

  for (genvar index = 0; index < Counters; index++) begin : g_preset
    always @(negedge clk) begin
      if (counter_fault.armed) begin
        tb_top.dut.u_regs.g_counter[index].u_counter.value_q = counter_fault.value;
        if (index == 0) begin
          counter_fault.presets++;
          $display("[%0t] tb_counter_fault: %0d counters set to %h", $time, Counters,
                   counter_fault.value);
        end
      end
    end
  end

endmodule
