// Hard-decision read source select checker

module ndb_hd_rd_select_checker
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reader_req_valid,
    input logic reader_req_ready,
    input logic reader_rsp_valid,
    input logic bank_rsp_valid,
    input logic buffer_rsp_valid,
    input logic taken_last
);

  // Both sides answer exactly at the fixed latency
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_rsp_valid || buffer_rsp_valid) |-> taken_last)
  else $error("hd_rd_select: answer with no request taken");

  assert property (@(posedge clk) disable iff (!rst_n) taken_last |-> reader_rsp_valid)
  else $error("hd_rd_select: request taken and not answered");

  assert property (@(posedge clk) disable iff (!rst_n) !(bank_rsp_valid && buffer_rsp_valid))
  else $error("hd_rd_select: both sides answered in one cycle");

  // Keep a request until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_req_valid && !reader_req_ready |=> reader_req_valid)
  else $error("hd_rd_select: request withdrawn");

endmodule

// Attach to every instance
bind ndb_hd_rd_select ndb_hd_rd_select_checker u_hd_rd_select_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .reader_req_valid(reader.req_valid),
    .reader_req_ready(reader.req_ready),
    .reader_rsp_valid(reader.rsp_valid),
    .bank_rsp_valid  (bank.rsp_valid),
    .buffer_rsp_valid(buffer.rsp_valid),
    .taken_last      (taken_q[HD_RD_LATENCY-1])
);
