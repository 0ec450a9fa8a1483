// Hard-decision read source select

module ndb_hd_rd_select
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ndb_hd_rd_if.banks  reader,
    ndb_hd_rd_if.reader bank,
    ndb_hd_rd_if.reader buffer
);

  logic from_buffer;
  logic taken;
  logic taken_q      [HD_RD_LATENCY];
  logic from_buffer_q[HD_RD_LATENCY];

  // Route the request by its source
  assign from_buffer       = (reader.req_source == SRC_REBUILD);

  assign bank.req_valid    = reader.req_valid && !from_buffer;
  assign bank.req_core     = reader.req_core;
  assign bank.req_bank     = reader.req_bank;
  assign bank.req_addr     = reader.req_addr;
  assign bank.req_source   = SRC_HD_BANK;

  assign buffer.req_valid  = reader.req_valid && from_buffer;
  assign buffer.req_core   = reader.req_core;
  assign buffer.req_bank   = reader.req_bank;
  assign buffer.req_addr   = reader.req_addr;
  assign buffer.req_source = SRC_REBUILD;

  assign reader.req_ready  = from_buffer ? buffer.req_ready : bank.req_ready;
  assign taken             = reader.req_valid && reader.req_ready;

  // Follow each request through the fixed latency of both sides
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < HD_RD_LATENCY; s++) taken_q[s] <= 1'b0;
    end else begin
      taken_q[0] <= taken;
      for (int s = 1; s < HD_RD_LATENCY; s++) taken_q[s] <= taken_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    from_buffer_q[0] <= from_buffer;
    for (int s = 1; s < HD_RD_LATENCY; s++) from_buffer_q[s] <= from_buffer_q[s-1];
  end

  // Return the answer of the side that took the request
  always_comb begin
    if (from_buffer_q[HD_RD_LATENCY-1]) begin
      reader.rsp_valid = taken_q[HD_RD_LATENCY-1] && buffer.rsp_valid;
      reader.rsp_data  = buffer.rsp_data;
      reader.rsp_crc   = buffer.rsp_crc;
    end else begin
      reader.rsp_valid = taken_q[HD_RD_LATENCY-1] && bank.rsp_valid;
      reader.rsp_data  = bank.rsp_data;
      reader.rsp_crc   = bank.rsp_crc;
    end
  end

endmodule
