// Output writer address channel
module ndb_out_aw
  import ndb_pkg::*;
  import ndb_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Completion record request, served first
    input  logic                  record_valid,
    input  logic [AXI_ADDR_W-1:0] record_addr,
    output logic                  record_take,

    // Data or metadata burst, or a discard
    input  logic                        burst_valid,
    output logic                        burst_take,
    input  logic                        burst_discard,
    input  logic     [  AXI_ADDR_W-1:0] burst_addr,
    input  logic     [BEAT_COUNT_W-1:0] burst_beats,
    input  logic                        burst_short_last,
    input  out_seq_t                    burst_seq,

    // W channel work and response owners, in address order
    input  logic      wcmd_room,
    output logic      wcmd_push,
    output out_wcmd_t wcmd,
    input  logic      btag_room,
    output logic      btag_push,
    output out_btag_t btag,

    // AXI write address channel
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awcache
);

  localparam logic [2:0] AwSize = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiableBufferable = 4'b0011;

  logic                         busy;
  logic                         room;
  logic                         aw_fire;
  logic                         discard_take;
  logic      [BEAT_COUNT_W-1:0] held_beats;
  logic                         held_short_last;
  out_btag_t                    held_btag;
  logic      [  AXI_ADDR_W-1:0] held_addr;
  logic      [             7:0] held_len;

  // Take new work only with the address slot empty and room for its entries,
  // so each queue sees at most one push a cycle
  assign room = !busy && wcmd_room && btag_room;
  assign record_take = room && record_valid;
  assign burst_take = room && !record_valid && burst_valid;
  assign discard_take = burst_take && burst_discard;
  assign aw_fire = m_axi_awvalid && m_axi_awready;

  // Hold one address until the slave takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (record_take || (burst_take && !burst_discard)) begin
      busy <= 1'b1;
    end else if (aw_fire) begin
      busy <= 1'b0;
    end
  end

  // Hold the command without its W kind, because the response owner's record
  // flag already tells a record from a burst
  always_ff @(posedge clk) begin
    if (record_take) begin
      held_addr       <= record_addr;
      held_len        <= '0;
      held_beats      <= BEAT_COUNT_W'(1);
      held_short_last <= 1'b0;
      held_btag       <= '{record: 1'b1, seq: '0};
    end else if (burst_take) begin
      held_addr       <= burst_addr;
      held_len        <= 8'(burst_beats - 1'b1);
      held_beats      <= burst_beats;
      held_short_last <= burst_short_last;
      held_btag       <= '{record: 1'b0, seq: burst_seq};
    end
  end

  // Queue the W work and the response owner on the address handshake
  always_comb begin
    wcmd_push = aw_fire;
    wcmd = '{
        kind: held_btag.record ? WCMD_RECORD : WCMD_BURST,
        beats: held_beats,
        short_last: held_short_last
    };
    btag_push = aw_fire;
    btag = held_btag;
    if (discard_take) begin
      wcmd_push = 1'b1;
      wcmd      = '{kind: WCMD_DISCARD, beats: burst_beats, short_last: 1'b0};
    end
  end

  assign m_axi_awvalid = rst_n && busy;
  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = held_addr;
  assign m_axi_awlen   = held_len;
  assign m_axi_awsize  = AwSize;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awcache = CacheModifiableBufferable;
  assign m_axi_awprot  = '0;

endmodule
