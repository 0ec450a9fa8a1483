// Hard-decision banks

module ndb_sched_hd_banks
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_CORES = MAX_CORES
) (
    input logic clk,
    input logic rst_n,

    ndb_hd_wr_if.banks hd_wr,
    ndb_hd_rd_if.banks chk_rd,
    ndb_hd_rd_if.banks out_rd,
    ndb_hd_rd_if.banks est_rd,
    ndb_hd_rd_if.banks rb_rd
);

  localparam int unsigned Readers = 4;
  localparam int unsigned Banks = NUM_CORES * BANKS_PER_CORE;
  localparam int unsigned BankIndexW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned EntryW = HD_WORD_W + CRC_W;
  localparam int unsigned RamAddrW = $clog2(HD_WORDS);
  localparam int unsigned Slices = 4;
  localparam int unsigned SliceW = HD_WORD_W / Slices;

  typedef logic [EntryW-1:0] entry_t;

  // Readers gathered into arrays
  logic                     req_valid  [Readers];
  core_id_t                 req_core   [Readers];
  bank_id_t                 req_bank   [Readers];
  word_addr_t               req_addr   [Readers];
  logic                     req_ready  [Readers];
  logic                     rsp_valid_q[Readers];
  entry_t                   rsp_q      [Readers];

  logic       [Readers-1:0] bank_req   [  Banks];
  logic       [Readers-1:0] bank_grant [  Banks];
  logic                     bank_write [  Banks];
  entry_t                   rdata      [  Banks];
  logic                     taken      [Readers];
  logic                     taken_q    [Readers];

  assign req_valid[0] = chk_rd.req_valid;
  assign req_valid[1] = out_rd.req_valid;
  assign req_valid[2] = est_rd.req_valid;
  assign req_valid[3] = rb_rd.req_valid;
  assign req_core[0]  = chk_rd.req_core;
  assign req_core[1]  = out_rd.req_core;
  assign req_core[2]  = est_rd.req_core;
  assign req_core[3]  = rb_rd.req_core;
  assign req_bank[0]  = chk_rd.req_bank;
  assign req_bank[1]  = out_rd.req_bank;
  assign req_bank[2]  = est_rd.req_bank;
  assign req_bank[3]  = rb_rd.req_bank;
  assign req_addr[0]  = chk_rd.req_addr;
  assign req_addr[1]  = out_rd.req_addr;
  assign req_addr[2]  = est_rd.req_addr;
  assign req_addr[3]  = rb_rd.req_addr;

  for (genvar k = 0; k < Banks; k++) begin : g_bank
    localparam int unsigned Core = k / BANKS_PER_CORE;
    localparam int unsigned Bank = k % BANKS_PER_CORE;

    word_addr_t                read_addr;
    logic       [RamAddrW-1:0] address;
    logic                      read_en;

    // Collect the readers of this bank
    always_comb begin
      for (int r = 0; r < Readers; r++) begin
        bank_req[k][r] = req_valid[r] && (req_core[r] == core_id_t'(Core)) && (req_bank[r] == bank_id_t'(Bank));
      end
    end

    assign bank_write[k] = hd_wr.valid[Core] && (hd_wr.bank[Core] == bank_id_t'(Bank));

    // Rotate among the readers, and hold them all off while the core writes
    ndb_arb_rr #(
        .N(Readers)
    ) u_arb (
        .clk   (clk),
        .rst_n (rst_n),
        .req   (bank_write[k] ? '0 : bank_req[k]),
        .accept(read_en),
        .grant (bank_grant[k])
    );

    always_comb begin
      read_addr = '0;
      for (int r = 0; r < Readers; r++) begin
        if (bank_grant[k][r]) read_addr = req_addr[r];
      end
    end

    assign read_en = (bank_grant[k] != '0);
    assign address = bank_write[k] ? hd_wr.addr[Core][RamAddrW-1:0] : read_addr[RamAddrW-1:0];

    ndb_ram_sp #(
        .WIDTH(EntryW),
        .DEPTH(HD_WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write[k] || read_en),
        .we   (bank_write[k]),
        .addr (address),
        .wdata({hd_wr.crc[Core], hd_wr.data[Core]}),
        .rdata(rdata[k])
    );
  end

  // Tell each reader whether its bank took it
  always_comb begin
    for (int r = 0; r < Readers; r++) begin
      taken[r] = 1'b0;
      for (int k = 0; k < Banks; k++) taken[r] = taken[r] | bank_grant[k][r];
      req_ready[r] = taken[r] && rst_n;
    end
  end

  assign chk_rd.req_ready = req_ready[0];
  assign out_rd.req_ready = req_ready[1];
  assign est_rd.req_ready = req_ready[2];
  assign rb_rd.req_ready  = req_ready[3];

  // Return each word two cycles after it was taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < Readers; r++) begin
        taken_q[r]     <= 1'b0;
        rsp_valid_q[r] <= 1'b0;
      end
    end else begin
      for (int r = 0; r < Readers; r++) begin
        taken_q[r]     <= taken[r];
        rsp_valid_q[r] <= taken_q[r];
      end
    end
  end

  // Select the bank of each lane slice by its own copy of the bank number
  // One register cannot drive the select of every bit of the word in time.
  // The copies carry keep so that synthesis does not merge them back, and the
  // last slice takes the CRC too.
  for (genvar r = 0; r < Readers; r++) begin : g_reader
    for (genvar s = 0; s < Slices; s++) begin : g_slice
      localparam int unsigned First = s * SliceW;
      localparam int unsigned Width = (s == Slices - 1) ? EntryW - First : SliceW;

      (* keep *) logic [BankIndexW-1:0] bank_copy;

      always_ff @(posedge clk) begin
        bank_copy <= BankIndexW'({req_core[r], req_bank[r]});
        rsp_q[r][First+:Width] <= rdata[bank_copy][First+:Width];
      end
    end
  end

  assign chk_rd.rsp_valid = rsp_valid_q[0] && rst_n;
  assign out_rd.rsp_valid = rsp_valid_q[1] && rst_n;
  assign est_rd.rsp_valid = rsp_valid_q[2] && rst_n;
  assign rb_rd.rsp_valid  = rsp_valid_q[3] && rst_n;
  assign chk_rd.rsp_data  = rsp_q[0][HD_WORD_W-1:0];
  assign out_rd.rsp_data  = rsp_q[1][HD_WORD_W-1:0];
  assign est_rd.rsp_data  = rsp_q[2][HD_WORD_W-1:0];
  assign rb_rd.rsp_data   = rsp_q[3][HD_WORD_W-1:0];
  assign chk_rd.rsp_crc   = rsp_q[0][EntryW-1:HD_WORD_W];
  assign out_rd.rsp_crc   = rsp_q[1][EntryW-1:HD_WORD_W];
  assign est_rd.rsp_crc   = rsp_q[2][EntryW-1:HD_WORD_W];
  assign rb_rd.rsp_crc    = rsp_q[3][EntryW-1:HD_WORD_W];

endmodule
