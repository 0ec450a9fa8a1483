// Hard-decision rotator and bank writer

module ndb_dec_hd_out
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
#(
    parameter int ROT_STAGES = 2,
    parameter int CRC_STAGES = 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 in_valid,
    input  logic [    COL_W-1:0] in_column,
    input  logic [    ROT_W-1:0] in_shift,
    input  logic [    SEQ_W-1:0] in_seq,
    input  logic [    LANES-1:0] in_hd,
    // Layers after the stopping layer and anything after an abort are dropped
    input  logic                 stop_valid,
    input  logic [    SEQ_W-1:0] stop_seq,
    input  logic                 abort,
    output logic                 busy,
    output logic                 wr_valid,
    output logic [    COL_W-1:0] wr_addr,
    output logic [HD_WORD_W-1:0] wr_data,
    output crc_t                 wr_crc
);

  typedef struct packed {
    logic [COL_W-1:0] column;
    logic [SEQ_W-1:0] seq;
  } side_t;

  logic                   rot_valid;
  logic  [     LANES-1:0] natural;
  side_t                  rot_side      [ROT_STAGES];
  logic  [     LANES-1:0] crc_data      [CRC_STAGES];
  side_t                  crc_side      [CRC_STAGES];
  logic  [CRC_STAGES-1:0] crc_valid_q;
  logic                   crc_out_valid;
  crc_t                   crc_value;
  logic  [ROT_STAGES-1:0] rot_valid_q;
  logic                   keep;

  // Rotate from the layer alignment back to natural order
  ndb_dec_rotator #(
      .LANES (LANES),
      .LANE_W(1),
      .STAGES(ROT_STAGES)
  ) u_rotator (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_amount(ROT_W'(0) - in_shift),
      .in_data  (in_hd),
      .out_valid(rot_valid),
      .out_data (natural)
  );

  always_ff @(posedge clk) begin
    rot_side[0] <= '{column: in_column, seq: in_seq};
    for (int s = 1; s < ROT_STAGES; s++) rot_side[s] <= rot_side[s-1];
  end

  // Code the word, carrying it beside the CRC tree
  ndb_crc32c_word #(
      .DATA_W(LANES),
      .STAGES(CRC_STAGES)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rot_valid),
      .in_data  (natural),
      .out_valid(crc_out_valid),
      .out_crc  (crc_value)
  );

  always_ff @(posedge clk) begin
    crc_data[0] <= natural;
    crc_side[0] <= rot_side[ROT_STAGES-1];
    for (int s = 1; s < CRC_STAGES; s++) begin
      crc_data[s] <= crc_data[s-1];
      crc_side[s] <= crc_side[s-1];
    end
  end

  // Track every word in flight for the drain at the end of a decode
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rot_valid_q <= '0;
      crc_valid_q <= '0;
    end else begin
      rot_valid_q <= {rot_valid_q[ROT_STAGES-2:0], in_valid};
      crc_valid_q <= {crc_valid_q[CRC_STAGES-2:0], rot_valid};
    end
  end

  // Drop words of layers after the stop
  assign keep = crc_out_valid && crc_valid_q[CRC_STAGES-1] && !abort
      && !(stop_valid && (crc_side[CRC_STAGES-1].seq != stop_seq));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) wr_valid <= 1'b0;
    else wr_valid <= keep;
  end

  always_ff @(posedge clk) begin
    if (keep) begin
      wr_addr <= crc_side[CRC_STAGES-1].column;
      wr_data <= crc_data[CRC_STAGES-1];
      wr_crc  <= crc_value;
    end
  end

  assign busy = (|rot_valid_q) || (|crc_valid_q) || wr_valid;

endmodule
