// Output writer data channel
module ndb_out_wdata
  import ndb_pkg::*;
  import ndb_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // W work in address order
    input  logic      wcmd_valid,
    input  out_wcmd_t wcmd,
    output logic      wcmd_pop,

    // Checked words
    input  logic                 word_valid,
    input  logic [HD_WORD_W-1:0] word_data,
    output logic                 word_pop,

    // Completion record of the job being completed
    input logic [AXI_DATA_W-1:0] record_data,

    // AXI write data channel
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast
);

  logic                    wvalid_q;
  logic [BEAT_COUNT_W-1:0] beat;
  logic                    high_half;
  logic                    advance;
  logic                    is_burst;
  logic                    is_record;
  logic                    is_discard;
  logic                    needs_word;
  logic                    last_beat;
  logic                    step;
  logic                    emit;
  logic [  AXI_DATA_W-1:0] beat_data;
  logic                    beat_short;
  logic                    short_q;

  assign advance    = !wvalid_q || m_axi_wready;
  assign is_burst   = wcmd_valid && (wcmd.kind == WCMD_BURST);
  assign is_record  = wcmd_valid && (wcmd.kind == WCMD_RECORD);
  assign is_discard = wcmd_valid && (wcmd.kind == WCMD_DISCARD);
  assign needs_word = is_burst || is_discard;
  assign last_beat  = (beat == wcmd.beats - 1'b1);

  // Move one beat when its source is there. A discard uses no bus cycle.
  assign step = wcmd_valid && (!needs_word || word_valid) && (is_discard || advance);
  assign emit = step && !is_discard;
  assign word_pop = step && needs_word && high_half;
  assign wcmd_pop = step && last_beat;

  // Pick the beat and mask the payload CRC lanes of the last metadata beat
  always_comb begin
    beat_data  = high_half ? word_data[HD_WORD_W-1:AXI_DATA_W] : word_data[AXI_DATA_W-1:0];
    beat_short = is_burst && wcmd.short_last && last_beat;
    if (is_record) beat_data = record_data;
    if (beat_short) begin
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (!META_LAST_STRB[b]) beat_data[8*b+:8] = '0;
      end
    end
  end

  // Track the beat in the command and the half of the head word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat      <= '0;
      high_half <= 1'b0;
    end else if (step) begin
      beat <= last_beat ? '0 : beat + 1'b1;
      if (needs_word) high_half <= !high_half;
    end
  end

  // Register the channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
    end else if (advance) begin
      wvalid_q <= emit;
    end
  end

  // Hold the channel quiet from the first cycle of reset
  assign m_axi_wvalid = rst_n && wvalid_q;

  always_ff @(posedge clk) begin
    if (advance && emit) begin
      m_axi_wdata <= beat_data;
      short_q     <= beat_short;
      m_axi_wlast <= last_beat;
    end
  end

  // Hold only whether the beat is short, because the other strobe lanes are
  // always set and would be constant flops
  assign m_axi_wstrb = short_q ? META_LAST_STRB : '1;

endmodule
