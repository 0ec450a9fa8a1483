// Plane buffer array

module ndb_ingress_pbuf
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_PLANE_BUFS = MAX_PLANE_BUFS
) (
    input logic clk,
    input logic rst_n,

    // Word write from the assembler
    input logic                          wr_valid,
    input pbuf_id_t                      wr_pbuf,
    input word_addr_t                    wr_addr,
    input logic       [PLANE_WORD_W-1:0] wr_data,
    input crc_t                          wr_crc,

    ndb_pbuf_rd_if.store map_rd,
    ndb_pbuf_rd_if.store est_rd
);

  localparam int unsigned EntryW = PLANE_WORD_W + CRC_W;
  localparam int unsigned RamAddrW = $clog2(PLANE_WORDS);

  typedef logic [EntryW-1:0] entry_t;

  logic     [NUM_PLANE_BUFS-1:0] write_sel;
  logic     [NUM_PLANE_BUFS-1:0] map_sel;
  logic     [NUM_PLANE_BUFS-1:0] est_sel;
  entry_t                        ram_rdata      [NUM_PLANE_BUFS];

  // Registered read requests, one cycle after the RAM access
  logic                          map_req_q;
  logic     [    MAX_PLANES-1:0] map_level_en_q;
  pbuf_id_t [    MAX_PLANES-1:0] map_pbuf_q;
  logic                          est_req_q;
  logic                          map_rsp_q;
  logic                          est_rsp_q;
  logic     [    MAX_PLANES-1:0] est_level_en_q;
  pbuf_id_t [    MAX_PLANES-1:0] est_pbuf_q;

  // Decode which buffers each port touches
  always_comb begin
    for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
      write_sel[b] = wr_valid && (wr_pbuf == pbuf_id_t'(b));
      map_sel[b]   = 1'b0;
      est_sel[b]   = 1'b0;
      for (int l = 0; l < MAX_PLANES; l++) begin
        if (map_rd.req_valid && map_rd.req_level_en[l] && (map_rd.req_pbuf[l] == pbuf_id_t'(b))) begin
          map_sel[b] = 1'b1;
        end
        if (est_rd.req_valid && est_rd.req_level_en[l] && (est_rd.req_pbuf[l] == pbuf_id_t'(b))) begin
          est_sel[b] = 1'b1;
        end
      end
    end
  end

  // One single-port RAM a buffer
  for (genvar b = 0; b < NUM_PLANE_BUFS; b++) begin : g_buf
    logic                      enable;
    logic       [RamAddrW-1:0] address;
    word_addr_t                source_addr;

    assign enable = write_sel[b] || map_sel[b] || est_sel[b];

    // Give the write priority, then the mapper
    always_comb begin
      if (write_sel[b]) source_addr = wr_addr;
      else if (map_sel[b]) source_addr = map_rd.req_addr;
      else source_addr = est_rd.req_addr;
    end

    assign address = source_addr[RamAddrW-1:0];

    ndb_ram_sp #(
        .WIDTH(EntryW),
        .DEPTH(PLANE_WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (enable),
        .we   (write_sel[b]),
        .addr (address),
        .wdata({wr_crc, wr_data}),
        .rdata(ram_rdata[b])
    );
  end

  // Track the reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_req_q <= 1'b0;
      est_req_q <= 1'b0;
      map_rsp_q <= 1'b0;
      est_rsp_q <= 1'b0;
    end else begin
      map_req_q <= map_rd.req_valid;
      est_req_q <= est_rd.req_valid;
      map_rsp_q <= map_req_q;
      est_rsp_q <= est_req_q;
    end
  end

  assign map_rd.rsp_valid = map_rsp_q && rst_n;
  assign est_rd.rsp_valid = est_rsp_q && rst_n;

  always_ff @(posedge clk) begin
    map_level_en_q <= map_rd.req_valid ? map_rd.req_level_en : '0;
    map_pbuf_q     <= map_rd.req_pbuf;
    est_level_en_q <= est_rd.req_valid ? est_rd.req_level_en : '0;
    est_pbuf_q     <= est_rd.req_pbuf;
  end

  // Pick one buffer's word, zero for a level that was not asked for
  function automatic entry_t pick(input logic enable, input pbuf_id_t pbuf,
                                  input entry_t words[NUM_PLANE_BUFS]);
    entry_t word;
    word = '0;
    for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
      if (enable && (pbuf == pbuf_id_t'(b))) word = words[b];
    end
    return word;
  endfunction

  // Select each level's buffer and register the response
  always_ff @(posedge clk) begin
    for (int l = 0; l < MAX_PLANES; l++) begin
      entry_t map_entry;
      entry_t est_entry;
      map_entry = pick(map_level_en_q[l], map_pbuf_q[l], ram_rdata);
      est_entry = pick(est_level_en_q[l], est_pbuf_q[l], ram_rdata);
      map_rd.rsp_data[l] <= map_entry[PLANE_WORD_W-1:0];
      map_rd.rsp_crc[l]  <= map_entry[EntryW-1:PLANE_WORD_W];
      est_rd.rsp_data[l] <= est_entry[PLANE_WORD_W-1:0];
      est_rd.rsp_crc[l]  <= est_entry[EntryW-1:PLANE_WORD_W];
    end
  end

endmodule
