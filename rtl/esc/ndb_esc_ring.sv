// Escalation report ring storage

module ndb_esc_ring
  import ndb_pkg::*;
#(
    parameter int NUM_ESC_ENTRIES = 16,
    localparam int PAIRS = ESC_PAIRS,
    localparam int PAIR_W = 64,
    localparam int ENTRY_W = $clog2(NUM_ESC_ENTRIES),
    localparam int PAIR_INDEX_W = $clog2(PAIRS)
) (
    input logic clk,
    input logic rst_n,

    // Report words from the builder
    input  logic                    wr_valid,
    output logic                    wr_ready,
    input  logic [     ENTRY_W-1:0] wr_entry,
    input  logic [PAIR_INDEX_W-1:0] wr_pair,
    input  logic [      PAIR_W-1:0] wr_data,
    output logic                    wr_idle,

    // Mark an entry as holding a whole report
    input logic               fill_valid,
    input logic [ENTRY_W-1:0] fill_entry,

    // Firmware window
    ndb_esc_rd_if.esc esc_rd,
    output logic read_error
);

  localparam int Depth = NUM_ESC_ENTRIES * PAIRS;
  localparam int AddrW = $clog2(Depth);
  localparam int StoredW = PAIR_W + CRC_W;
  localparam int ReportWords = 2 * PAIRS;

  logic [NUM_ESC_ENTRIES-1:0] filled_q;
  logic [        ENTRY_W-1:0] read_entry;

  logic                       stage_valid_q;
  logic [          AddrW-1:0] stage_addr_q;
  logic [        StoredW-1:0] stage_word_q;
  logic                       stage_drain;
  logic [          CRC_W-1:0] write_crc;
  /* verilator lint_off UNUSEDSIGNAL */
  // The write CRC is combinational, so its valid follows wr_valid
  logic                       write_crc_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       read_crc_valid;

  logic                       read_ram;
  logic [          AddrW-1:0] read_addr;
  logic                       read_valid_q;
  logic                       read_from_ram_q;
  logic                       read_high_q;
  logic [          CRC_W-1:0] read_crc;
  logic                       read_mismatch;

  logic                       ram_en;
  logic                       ram_we;
  logic [          AddrW-1:0] ram_addr;
  logic [        StoredW-1:0] ram_rdata;

  logic                       rsp_valid_q;
  logic [     APB_DATA_W-1:0] rsp_rdata_q;
  logic                       rsp_error_q;

  // Address of a pair
  function automatic logic [AddrW-1:0] pair_addr(logic [ENTRY_W-1:0] entry,
                                                 logic [PAIR_INDEX_W-1:0] pair);
    return AddrW'(entry) * AddrW'(PAIRS) + AddrW'(pair);
  endfunction

  // Protect each pair with its CRC-32C
  ndb_crc32c_word #(
      .DATA_W(PAIR_W),
      .STAGES(0)
  ) u_write_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_valid),
      .in_data  (wr_data),
      .out_valid(write_crc_valid),
      .out_crc  (write_crc)
  );

  // Take firmware reads of report words that are stored
  assign read_entry = esc_rd.req_entry[ENTRY_W-1:0];
  assign read_ram = esc_rd.req_valid && (int'(esc_rd.req_word) < ReportWords)
                  && (int'(esc_rd.req_entry) < NUM_ESC_ENTRIES) && filled_q[read_entry];
  assign read_addr = pair_addr(read_entry, PAIR_INDEX_W'(esc_rd.req_word >> 1));

  // Firmware reads take the port first, so a pending write waits a cycle
  assign stage_drain = stage_valid_q && !read_ram;
  assign wr_ready = !stage_valid_q || stage_drain;
  assign wr_idle = !stage_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid_q <= 1'b0;
    else if (wr_ready) stage_valid_q <= wr_valid;
  end

  always_ff @(posedge clk) begin
    if (wr_valid && wr_ready) begin
      stage_addr_q <= pair_addr(wr_entry, wr_pair);
      stage_word_q <= {write_crc, wr_data};
    end
  end

  // Keep the RAM idle in reset, when the stage and window flops are not yet cleared
  assign ram_en   = rst_n && (read_ram || stage_drain);
  assign ram_we   = !read_ram;
  assign ram_addr = read_ram ? read_addr : stage_addr_q;

  ndb_ram_sp #(
      .WIDTH(StoredW),
      .DEPTH(Depth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(stage_word_q),
      .rdata(ram_rdata)
  );

  // Mark entries that hold a report, so unwritten entries read 0
  always_ff @(posedge clk) begin
    if (!rst_n) filled_q <= '0;
    else if (fill_valid) filled_q[fill_entry] <= 1'b1;
  end

  // Follow a firmware read to the RAM output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q    <= 1'b0;
      read_from_ram_q <= 1'b0;
      read_high_q     <= 1'b0;
    end else begin
      read_valid_q    <= esc_rd.req_valid;
      read_from_ram_q <= read_ram;
      read_high_q     <= esc_rd.req_word[0];
    end
  end

  // Check the stored CRC-32C of the pair
  ndb_crc32c_word #(
      .DATA_W(PAIR_W),
      .STAGES(0)
  ) u_read_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_from_ram_q),
      .in_data  (ram_rdata[PAIR_W-1:0]),
      .out_valid(read_crc_valid),
      .out_crc  (read_crc)
  );

  assign read_mismatch = read_crc_valid && (read_crc != ram_rdata[PAIR_W+:CRC_W]);

  // Answer with the selected half, or with an error on a mismatch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_valid_q <= read_valid_q;
      rsp_error_q <= read_valid_q && read_mismatch;
      if (read_valid_q) begin
        if (!read_from_ram_q || read_mismatch) rsp_rdata_q <= '0;
        else if (read_high_q) rsp_rdata_q <= ram_rdata[APB_DATA_W+:APB_DATA_W];
        else rsp_rdata_q <= ram_rdata[APB_DATA_W-1:0];
      end
    end
  end

  assign esc_rd.rsp_valid = rsp_valid_q;
  assign esc_rd.rsp_rdata = rsp_rdata_q;
  assign esc_rd.rsp_error = rsp_error_q;
  assign read_error = rsp_valid_q && rsp_error_q;

endmodule
