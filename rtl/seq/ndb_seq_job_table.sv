// Job table read-modify-write pipeline
module ndb_seq_job_table
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 64
) (
    input logic clk,
    input logic rst_n,

    // Descriptor store on acceptance
    input  logic       accept_valid,
    input  job_id_t    accept_job,
    input  job_desc_t  accept_desc,
    input  logic       accept_soft4,
    input  cell_type_e accept_cell,
    input  logic       accept_nbr,
    output logic       stored_valid,
    output job_id_t    stored_job,

    // Events in, one a cycle
    input logic       ev_valid,
    input seq_event_t ev,

    // Job one stage ahead of the ladder
    output job_id_t p2_job,

    // Ladder stage
    output logic       p3_valid,
    output seq_event_t p3_event,
    output job_desc_t  p3_desc,
    output logic       p3_soft4,
    output cell_type_e p3_cell,
    output logic       p3_nbr,
    output logic       p3_desc_ok,
    output job_ctrl_t  p3_ctrl,
    output logic       p3_ctrl_ok,
    input  logic       p3_we,
    input  job_ctrl_t  p3_new_ctrl
);

  localparam int unsigned AddrW = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;
  localparam int unsigned DescEntryW = DESC_WORDS * (DESC_WORD_W + CRC_W);
  localparam int unsigned CtrlEntryW = CTRL_W + CRC_W;
  localparam int unsigned History = 3;

  typedef logic [DESC_WORDS-1:0][DESC_WORD_W-1:0] desc_words_t;
  typedef logic [DESC_WORDS-1:0][CRC_W-1:0] desc_crcs_t;

  // Descriptor write stage
  logic                         store_valid_q;
  job_id_t                      store_job_q;
  job_entry_t                   store_entry_q;
  desc_words_t                  store_words;
  desc_crcs_t                   store_crc;

  // Pipeline stages
  logic                         p1_valid;
  logic                         p2_valid;
  logic                         p3_valid_q;
  seq_event_t                   p1_event;
  seq_event_t                   p2_event;
  seq_event_t                   p3_event_q;
  logic        [DescEntryW-1:0] desc_rdata;
  logic        [CtrlEntryW-1:0] ctrl_rdata;
  desc_words_t                  p2_desc_words;
  desc_crcs_t                   p2_desc_crc;
  logic        [    CTRL_W-1:0] p2_ctrl_bits;
  crc_t                         p2_ctrl_crc;
  desc_crcs_t                   check_desc_crc;
  crc_t                         check_ctrl_crc;
  job_entry_t                   p2_entry;
  job_desc_t                    p3_desc_q;
  logic                         p3_soft4_q;
  cell_type_e                   p3_cell_q;
  logic                         p3_nbr_q;
  logic                         p3_desc_ok_q;
  job_ctrl_t                    p3_ctrl_raw;
  logic                         p3_ctrl_ok_q;

  // Write-back stage and the writes that a read in flight missed
  logic                         p4_valid;
  job_id_t                      p4_job;
  job_ctrl_t                    p4_ctrl;
  crc_t                         p4_crc;
  logic                         hist_valid     [History];
  job_id_t                      hist_job       [History];
  job_ctrl_t                    hist_ctrl      [History];

  // Register the descriptor, then store it with a CRC per word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
    end else begin
      store_valid_q <= accept_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      store_job_q <= accept_job;
      store_entry_q <= '{
          nbr: accept_nbr,
          cell_type: accept_cell,
          soft4: accept_soft4,
          desc: accept_desc
      };
    end
  end

  // Pad the last word with zeros after the register, so no flop holds the pad
  assign store_words = desc_words_t'(DESC_PAD_W'(store_entry_q));

  for (genvar w = 0; w < DESC_WORDS; w++) begin : g_desc_crc
    crc_t write_crc;
    crc_t read_crc;

    /* verilator lint_off PINCONNECTEMPTY */
    // Unused flags and side outputs are left open
    ndb_crc32c_word #(
        .DATA_W(DESC_WORD_W),
        .STAGES(0)
    ) u_write_crc (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (1'b1),
        .in_data  (store_words[w]),
        .out_valid(),
        .out_crc  (write_crc)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    /* verilator lint_off PINCONNECTEMPTY */
    // Unused flags and side outputs are left open
    ndb_crc32c_word #(
        .DATA_W(DESC_WORD_W),
        .STAGES(0)
    ) u_read_crc (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (1'b1),
        .in_data  (p2_desc_words[w]),
        .out_valid(),
        .out_crc  (read_crc)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign store_crc[w]      = write_crc;
    assign check_desc_crc[w] = read_crc;
  end

  assign stored_valid = store_valid_q;
  assign stored_job   = store_job_q;

  ndb_ram_1r1w #(
      .WIDTH(DescEntryW),
      .DEPTH(NUM_JOBS)
  ) u_desc_ram (
      .clk  (clk),
      .re   (ev_valid),
      .raddr(AddrW'(ev.job)),
      .rdata(desc_rdata),
      .we   (store_valid_q),
      .waddr(AddrW'(store_job_q)),
      .wdata({store_crc, store_words})
  );

  ndb_ram_1r1w #(
      .WIDTH(CtrlEntryW),
      .DEPTH(NUM_JOBS)
  ) u_ctrl_ram (
      .clk  (clk),
      .re   (ev_valid),
      .raddr(AddrW'(ev.job)),
      .rdata(ctrl_rdata),
      .we   (p4_valid),
      .waddr(AddrW'(p4_job)),
      .wdata({p4_crc, p4_ctrl})
  );

  // Carry the event along the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid   <= 1'b0;
      p2_valid   <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid   <= ev_valid;
      p2_valid   <= p1_valid;
      p3_valid_q <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    p1_event      <= ev;
    p2_event      <= p1_event;
    p3_event_q    <= p2_event;
    p2_desc_words <= desc_rdata[DESC_PAD_W-1:0];
    p2_desc_crc   <= desc_rdata[DescEntryW-1:DESC_PAD_W];
    p2_ctrl_bits  <= ctrl_rdata[CTRL_W-1:0];
    p2_ctrl_crc   <= ctrl_rdata[CtrlEntryW-1:CTRL_W];
  end

  // Check every stored word
  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_crc32c_word #(
      .DATA_W(CTRL_W),
      .STAGES(0)
  ) u_ctrl_read_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (p2_ctrl_bits),
      .out_valid(),
      .out_crc  (check_ctrl_crc)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign p2_entry = job_entry_t'(DESC_W'(p2_desc_words));

  always_ff @(posedge clk) begin
    p3_desc_q    <= p2_entry.desc;
    p3_soft4_q   <= p2_entry.soft4;
    p3_cell_q    <= p2_entry.cell_type;
    p3_nbr_q     <= p2_entry.nbr;
    p3_desc_ok_q <= (p2_desc_crc == check_desc_crc);
    p3_ctrl_raw  <= job_ctrl_t'(p2_ctrl_bits);
    p3_ctrl_ok_q <= (p2_ctrl_crc == check_ctrl_crc);
  end

  // Forward the youngest write that the read missed
  always_comb begin
    p3_ctrl    = p3_ctrl_raw;
    p3_ctrl_ok = p3_ctrl_ok_q;
    for (int h = History - 1; h >= 0; h--) begin
      if (hist_valid[h] && (hist_job[h] == p3_event_q.job)) begin
        p3_ctrl    = hist_ctrl[h];
        p3_ctrl_ok = 1'b1;
      end
    end
    if (p4_valid && (p4_job == p3_event_q.job)) begin
      p3_ctrl    = p4_ctrl;
      p3_ctrl_ok = 1'b1;
    end
  end

  assign p2_job     = p2_event.job;
  assign p3_valid   = p3_valid_q;
  assign p3_event   = p3_event_q;
  assign p3_desc    = p3_desc_q;
  assign p3_soft4   = p3_soft4_q;
  assign p3_cell    = p3_cell_q;
  assign p3_nbr     = p3_nbr_q;
  assign p3_desc_ok = p3_desc_ok_q;

  // Write back the new control word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p4_valid <= 1'b0;
      for (int h = 0; h < History; h++) hist_valid[h] <= 1'b0;
    end else begin
      p4_valid      <= p3_valid_q && p3_we;
      hist_valid[0] <= p4_valid;
      for (int h = 1; h < History; h++) hist_valid[h] <= hist_valid[h-1];
    end
  end

  always_ff @(posedge clk) begin
    p4_job       <= p3_event_q.job;
    p4_ctrl      <= p3_new_ctrl;
    hist_job[0]  <= p4_job;
    hist_ctrl[0] <= p4_ctrl;
    for (int h = 1; h < History; h++) begin
      hist_job[h]  <= hist_job[h-1];
      hist_ctrl[h] <= hist_ctrl[h-1];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_crc32c_word #(
      .DATA_W(CTRL_W),
      .STAGES(0)
  ) u_ctrl_write_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (p4_ctrl),
      .out_valid(),
      .out_crc  (p4_crc)
  );
  /* verilator lint_on PINCONNECTEMPTY */


endmodule
