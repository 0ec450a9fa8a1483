// Output writer assertions
module ndb_out_writer_sva
  import ndb_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 64
) (
    input logic clk,
    input logic rst_n,

    // Job port
    input logic                           cmd_valid,
    input logic                           cmd_ready,
    input job_id_t                        cmd_job,
    input logic         [ HOST_TAG_W-1:0] cmd_host_tag,
    input logic         [HOST_ADDR_W-1:0] cmd_data_addr,
    input logic         [HOST_ADDR_W-1:0] cmd_meta_addr,
    input logic         [      LBA_W-1:0] cmd_lba,
    input data_source_e                   cmd_source,
    input logic                           cmd_erased,
    input sense_count_e                   cmd_sense,
    input logic                           done_valid,
    input logic                           done_ready,
    input job_id_t                        done_job,
    input out_status_e                    done_status,

    // Bank read port
    input logic       req_valid,
    input logic       req_ready,
    input core_id_t   req_core,
    input bank_id_t   req_bank,
    input word_addr_t req_addr,
    input logic       rsp_valid,

    // Internal queues
    input logic word_push,
    input logic word_full,
    input logic end_push,
    input logic end_erased,
    input logic verify_empty,
    input logic wcmd_burst,
    input logic word_empty,

    // AXI4 write master
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready
);

  localparam int unsigned PtrW = $clog2(OUTSTANDING);
  localparam int unsigned PageBeats = 4096 / AXI_STRB_W;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [7:0] burst_len[OUTSTANDING];
  logic [PtrW:0] aw_count;
  logic [PtrW:0] wburst_count;
  logic [PtrW:0] b_count;
  logic [7:0] beat;
  logic [7:0] head_len;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // Nothing is offered or taken in reset
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("out_writer: AXI valid or ready high in reset");

  assert property (@(posedge clk) !rst_n |-> !cmd_ready && !done_valid && !req_valid)
  else $error("out_writer: job or bank port active in reset");

  // Address channel holds its request
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ) && $stable(
      m_axi_awcache
  ) && $stable(
      m_axi_awprot
  ))
  else $error("out_writer: AW request dropped or changed before AWREADY");

  // Fixed burst attributes
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01
      && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000)
  else $error("out_writer: AW attributes differ from the fixed set");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 8'(AXI_MAX_BURST) && m_axi_awaddr[3:0] == '0)
  else
    $error(
        "out_writer: AW longer than 16 beats or unaligned (addr %h len %0d)",
        m_axi_awaddr,
        m_axi_awlen
    );

  // No burst crosses a 4 KiB boundary
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen}) < 9'(PageBeats))
  else $error("out_writer: burst at %h of %0d beats crosses 4 KiB", m_axi_awaddr, m_axi_awlen + 1);

  // Data channel holds its beat
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("out_writer: W beat dropped or changed before WREADY");

  // Track accepted addresses, finished bursts and responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count     <= '0;
      wburst_count <= '0;
      b_count      <= '0;
      beat         <= '0;
    end else begin
      if (aw_fire) begin
        burst_len[aw_count[PtrW-1:0]] <= m_axi_awlen;
        aw_count <= aw_count + 1'b1;
      end
      if (w_fire) begin
        beat <= m_axi_wlast ? '0 : beat + 1'b1;
        if (m_axi_wlast) wburst_count <= wburst_count + 1'b1;
      end
      if (b_fire) b_count <= b_count + 1'b1;
    end
  end

  assign head_len = burst_len[wburst_count[PtrW-1:0]];

  // No write beat before its address
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_count != wburst_count)
  else $error("out_writer: W beat before its AW");

  // WLAST exactly on the last beat of each burst
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && aw_count != wburst_count |-> m_axi_wlast == (beat == head_len))
  else
    $error(
        "out_writer: WLAST %0d on beat %0d of a %0d-beat burst", m_axi_wlast, beat, head_len + 1
    );

  // Stay within the tracking depth
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_count - b_count) <= (PtrW + 1)'(OUTSTANDING))
  else $error("out_writer: more AW outstanding than the checker tracks");

  // A response only for a burst whose data is complete
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> b_count != wburst_count)
  else $error("out_writer: write response without a finished burst");

  // Job port handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_job
  ) && $stable(
      cmd_host_tag
  ) && $stable(
      cmd_data_addr
  ) && $stable(
      cmd_meta_addr
  ) && $stable(
      cmd_lba
  ) && $stable(
      cmd_erased
  ) && $stable(
      cmd_sense
  ))
  else $error("out_writer: output command changed before it was taken");

  // An erased page has no decode, so no sense count
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> (cmd_sense <= SENSE_SOFT4) && (!cmd_erased || (cmd_sense == SENSE_NONE)))
  else $error("out_writer: sense count %0d with erased %0b", cmd_sense, cmd_erased);

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_job
  ) && $stable(
      done_status
  ))
  else $error("out_writer: done dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_erased |-> cmd_source inside {SRC_HD_BANK, SRC_REBUILD})
  else $error("out_writer: output command from an unknown source");

  // Host addresses are 16-byte aligned
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd_data_addr[3:0] == '0 && cmd_meta_addr[3:0] == '0)
  else $error("out_writer: unaligned host address");

  // Bank read handshake and its fixed latency
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_core
  ) && $stable(
      req_bank
  ))
  else $error("out_writer: bank read request changed before it was taken");

  // Count the cycles out of reset, because a reset of one cycle inside the
  // read latency rightly drops the answer
  logic [HD_RD_LATENCY-1:0] out_of_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) out_of_reset_q <= '0;
    else out_of_reset_q <= {out_of_reset_q[HD_RD_LATENCY-2:0], 1'b1};
  end

  assert property (@(posedge clk) disable iff (!rst_n) (&out_of_reset_q) |-> rsp_valid == $past(
      req_valid && req_ready, HD_RD_LATENCY
  ))
  else $error("out_writer: bank answer out of step with its request");

  // Internal invariants
  assert property (@(posedge clk) disable iff (!rst_n) word_push |-> !word_full)
  else $error("out_writer: checked word with the word buffer full");

  assert property (@(posedge clk) disable iff (!rst_n) end_push && !end_erased |-> !verify_empty)
  else $error("out_writer: job finished before its word check");

  assert property (@(posedge clk) disable iff (!rst_n) wcmd_burst |-> !word_empty)
  else $error("out_writer: burst data not in the word buffer");

endmodule
