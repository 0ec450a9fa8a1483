// Rebuild buffer

module ndb_rebuild_buffer
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // XOR engine, read data one cycle after the read
    input  logic                       xor_busy,
    input  logic                       xor_rd_en,
    input  word_addr_t                 xor_rd_addr,
    output logic       [HD_WORD_W-1:0] xor_rd_data,
    output crc_t                       xor_rd_crc,
    input  logic                       xor_wr_en,
    input  word_addr_t                 xor_wr_addr,
    input  logic       [HD_WORD_W-1:0] xor_wr_data,
    input  crc_t                       xor_wr_crc,

    // Readers of the rebuilt payload
    ndb_hd_rd_if.banks chk_rd,
    ndb_hd_rd_if.banks out_rd
);

  localparam int unsigned Halves = 2;
  localparam int unsigned HalfDepth = (HD_WORDS + 1) / 2;
  localparam int unsigned RowW = WORD_ADDR_W - 1;
  localparam int unsigned EntryW = HD_WORD_W + CRC_W;
  localparam int unsigned Readers = 2;

  typedef logic [EntryW-1:0] entry_t;

  logic       [Readers-1:0] read_req;
  logic       [Readers-1:0] read_grant;
  logic                     read_take;
  word_addr_t               read_addr;
  logic                     taken_q     [Readers];
  logic                     rsp_valid_q [Readers];
  logic                     read_half_q;
  logic                     xor_half_q;
  entry_t                   rdata       [ Halves];
  entry_t                   rsp_q;

  logic                     half_en     [ Halves];
  logic                     half_we     [ Halves];
  logic       [   RowW-1:0] half_addr   [ Halves];

  // Let a reader in only while the XOR engine is idle, one read a cycle
  assign read_req = xor_busy ? '0 : {out_rd.req_valid, chk_rd.req_valid};

  ndb_arb_rr #(
      .N(Readers)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (read_req),
      .accept(read_take),
      .grant (read_grant)
  );

  assign read_take = (read_grant != '0);
  assign read_addr = read_grant[1] ? out_rd.req_addr : chk_rd.req_addr;
  assign chk_rd.req_ready = rst_n && read_grant[0];
  assign out_rd.req_ready = rst_n && read_grant[1];

  // Even words in one half and odd words in the other, so the engine can
  // read one half while it writes the other
  for (genvar h = 0; h < Halves; h++) begin : g_half
    always_comb begin
      half_en[h]   = 1'b0;
      half_we[h]   = 1'b0;
      half_addr[h] = '0;
      if (xor_wr_en && (xor_wr_addr[0] == 1'(h))) begin
        half_en[h]   = 1'b1;
        half_we[h]   = 1'b1;
        half_addr[h] = xor_wr_addr[RowW:1];
      end else if (xor_rd_en && (xor_rd_addr[0] == 1'(h))) begin
        half_en[h]   = 1'b1;
        half_addr[h] = xor_rd_addr[RowW:1];
      end else if (read_take && (read_addr[0] == 1'(h))) begin
        half_en[h]   = 1'b1;
        half_addr[h] = read_addr[RowW:1];
      end
    end

    ndb_ram_sp #(
        .WIDTH(EntryW),
        .DEPTH(HalfDepth)
    ) u_ram (
        .clk  (clk),
        .en   (half_en[h]),
        .we   (half_we[h]),
        .addr (half_addr[h]),
        .wdata({xor_wr_crc, xor_wr_data}),
        .rdata(rdata[h])
    );
  end

  // Engine reads come straight from the RAM
  always_ff @(posedge clk) begin
    if (xor_rd_en) xor_half_q <= xor_rd_addr[0];
    if (read_take) read_half_q <= read_addr[0];
  end

  assign xor_rd_data = rdata[xor_half_q][HD_WORD_W-1:0];
  assign xor_rd_crc  = rdata[xor_half_q][EntryW-1:HD_WORD_W];

  // Reader answers two cycles after the request was taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < Readers; r++) begin
        taken_q[r]     <= 1'b0;
        rsp_valid_q[r] <= 1'b0;
      end
    end else begin
      for (int r = 0; r < Readers; r++) begin
        taken_q[r]     <= read_grant[r];
        rsp_valid_q[r] <= taken_q[r];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (taken_q[0] || taken_q[1]) rsp_q <= rdata[read_half_q];
  end

  assign chk_rd.rsp_valid = rsp_valid_q[0] && rst_n;
  assign out_rd.rsp_valid = rsp_valid_q[1] && rst_n;
  assign chk_rd.rsp_data  = rsp_q[HD_WORD_W-1:0];
  assign out_rd.rsp_data  = rsp_q[HD_WORD_W-1:0];
  assign chk_rd.rsp_crc   = rsp_q[EntryW-1:HD_WORD_W];
  assign out_rd.rsp_crc   = rsp_q[EntryW-1:HD_WORD_W];

  // The buffer holds one payload, so bank and source say nothing here
  logic unused_fields;
  assign unused_fields = ^{
    chk_rd.req_core,
    chk_rd.req_bank,
    chk_rd.req_source,
    out_rd.req_core,
    out_rd.req_bank,
    out_rd.req_source
  };

endmodule
