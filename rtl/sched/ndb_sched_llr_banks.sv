// LLR banks

module ndb_sched_llr_banks
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_CORES = MAX_CORES
) (
    input logic clk,
    input logic rst_n,

    ndb_llr_wr_if.banks llr_wr,
    ndb_llr_rd_if.banks llr_rd
);

  localparam int unsigned EntryW = LLR_WORD_W + CRC_W;
  localparam int unsigned RamAddrW = $clog2(LLR_WORDS);
  localparam int unsigned Slices = 4;
  localparam int unsigned SliceW = LLR_WORD_W / Slices;

  typedef logic [EntryW-1:0] entry_t;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    entry_t   rdata       [BANKS_PER_CORE];
    logic     req_q;
    bank_id_t bank_q;
    logic     rsp_valid_q;
    entry_t   rsp_q;

    for (genvar b = 0; b < BANKS_PER_CORE; b++) begin : g_bank
      logic                write_sel;
      logic                read_sel;
      logic [RamAddrW-1:0] address;

      // The mapper fills one bank while the core reads the other
      assign write_sel = llr_wr.valid && (llr_wr.core == core_id_t'(c)) && (llr_wr.bank == bank_id_t'(b));
      assign read_sel = llr_rd.req_valid[c] && (llr_rd.req_bank[c] == bank_id_t'(b));
      assign address = write_sel ? llr_wr.addr[RamAddrW-1:0] : llr_rd.req_addr[c][RamAddrW-1:0];

      ndb_ram_sp #(
          .WIDTH(EntryW),
          .DEPTH(LLR_WORDS)
      ) u_ram (
          .clk  (clk),
          .en   (write_sel || read_sel),
          .we   (write_sel),
          .addr (address),
          .wdata({llr_wr.crc, llr_wr.data}),
          .rdata(rdata[b])
      );
    end

    // Return the word two cycles after the request
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_q       <= 1'b0;
        rsp_valid_q <= 1'b0;
      end else begin
        req_q       <= llr_rd.req_valid[c];
        rsp_valid_q <= req_q;
      end
    end

    always_ff @(posedge clk) begin
      bank_q <= llr_rd.req_bank[c];
      rsp_q[SliceW-1:0] <= rdata[bank_q][SliceW-1:0];
    end

    // Select the bank of the other lane slices by copies of the bank number
    // One register cannot drive the select of every bit of the word in time.
    // The copies carry keep so that synthesis does not merge them back, and the
    // last slice takes the CRC too.
    for (genvar s = 1; s < Slices; s++) begin : g_slice
      localparam int unsigned First = s * SliceW;
      localparam int unsigned Width = (s == Slices - 1) ? EntryW - First : SliceW;

      (* keep *) bank_id_t bank_copy;

      always_ff @(posedge clk) begin
        bank_copy <= llr_rd.req_bank[c];
        rsp_q[First+:Width] <= rdata[bank_copy][First+:Width];
      end
    end

    assign llr_rd.rsp_valid[c] = rsp_valid_q && rst_n;
    assign llr_rd.rsp_data[c]  = rsp_q[LLR_WORD_W-1:0];
    assign llr_rd.rsp_crc[c]   = rsp_q[EntryW-1:LLR_WORD_W];
  end

endmodule
