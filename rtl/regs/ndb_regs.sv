// APB4 register block

module ndb_regs
  import ndb_pkg::*;
#(
    parameter int NUM_CORES = 2,
    parameter int NUM_JOBS = 64,
    parameter int NUM_DIES = 16,
    /* verilator lint_off UNUSEDPARAM */
    // Kept so that every unit takes the same build parameters
    parameter int NUM_READ_CTX = 16,
    parameter int NUM_PLANE_BUFS = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter int NUM_ESC_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every write writes a whole register and protection is not checked
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // Settings for the units
    output cfg_t cfg,

    // Retry table, LLR table and ring windows
    ndb_retry_if.regs  retry,
    ndb_tbl_if.regs    tbl,
    ndb_esc_rd_if.regs esc_rd,

    // Ring indexes and events
    input logic    [RING_INDEX_W-1:0] cpl_tail,
    input logic    [      ESC_ID_W:0] esc_tail,
    /* verilator lint_off UNUSEDSIGNAL */
    // Fields of cores past NUM_CORES are never driven
    input events_t                    events
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] AddrId = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] AddrBuild = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] AddrCtrl = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] AddrIterCap = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] AddrOffsets = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] AddrErasedThreshold = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] AddrRoundTimeout = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] AddrRetryCtrl = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] AddrCplBaseLo = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] AddrCplBaseHi = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] AddrCplSize = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] AddrCplTail = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] AddrCplHead = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] AddrEscTail = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] AddrEscHead = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] AddrLlrCommit = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] AddrIrqStatus = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] AddrIrqEnable = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] AddrCntClear = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] AddrCellType = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] AddrFeatures = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] AddrBlockRows = 16'h0054;

  // Counter pages, as the address bits above each page
  localparam logic [9:0] CounterPage = 10'h004;
  localparam logic [11:0] CorePage = 12'h014;

  // Reset values
  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4E44_4201;

  // Features beyond the first release: four-level input, QLC dies, neighbor read
  localparam logic [APB_DATA_W-1:0] FeaturesValue = 32'h0000_0007;
  localparam int CtrlW = 5;
  localparam logic [CtrlW-1:0] CtrlReset = 5'b00110;
  localparam logic [4:0] IterCapReset = 5'd31;
  localparam logic [BETA_W-1:0] BetaReset = 4'd1;
  localparam logic [BETA_W-1:0] BetaCReset = 4'd0;
  localparam logic [ONES_W-1:0] ErasedThresholdReset = 16'h0040;
  localparam logic [TIMEOUT_W-1:0] RoundTimeoutReset = 32'h0004_0000;
  localparam logic [RING_INDEX_W-1:0] CplSizeReset = 16'h0010;

  // Build identification
  localparam logic [APB_DATA_W-1:0] BuildValue = {
    3'd0, 5'(NUM_ESC_ENTRIES), 3'd0, 5'(NUM_DIES), 1'b0, 7'(NUM_JOBS), 6'd0, 2'(NUM_CORES)
  };

  // Counters, in register order
  localparam int NumEventCounters = 16;
  localparam int NumCounters = NumEventCounters + 2 * NUM_CORES;
  localparam int CounterW = 32;
  localparam int AmountW = ITER_W;
  localparam int DpErrorCounter = 9;
  localparam int IrqBits = 7;
  localparam int EscIndexW = $clog2(NUM_ESC_ENTRIES) + 1;
  localparam int IterCapW = 5;
  localparam int CplBaseLsb = 4;

  // Register fields
  typedef struct packed {
    logic [APB_DATA_W-2*BETA_W-5:0] reserved_high;
    logic [BETA_W-1:0]              beta_c;
    logic [3:0]                     reserved_low;
    logic [BETA_W-1:0]              beta;
  } offsets_reg_t;

  typedef struct packed {
    logic [ONES_W-1:0]                          ones_margin;
    logic [APB_DATA_W-ONES_W-RETRY_INDEX_W-1:0] reserved;
    logic [RETRY_INDEX_W-1:0]                   retry_count;
  } retry_ctrl_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-RING_INDEX_W-2:0] reserved;
    logic                               phase;
    logic [RING_INDEX_W-1:0]            tail;
  } cpl_tail_reg_t;

  typedef enum logic [1:0] {
    TARGET_NONE,
    TARGET_REG,
    TARGET_TABLE,
    TARGET_RING
  } target_e;

  typedef enum logic [2:0] {
    BUS_IDLE,
    BUS_TABLE_REQ,
    BUS_TABLE_RSP,
    BUS_RING_RSP,
    BUS_COMMIT_WAIT,
    BUS_DECODE,
    BUS_DONE
  } bus_state_e;

  bus_state_e                                bus_state_q;
  target_e                                   target;
  target_e                                   target_q;
  logic                                      read_only;
  logic            [         APB_DATA_W-1:0] read_value;
  logic                                      pready_q;
  logic                                      pslverr_q;
  logic            [         APB_DATA_W-1:0] prdata_q;
  logic            [         APB_ADDR_W-1:0] addr_q;
  logic                                      write_q;
  logic                                      reg_write;
  logic                                      commit_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the write data views
  offsets_reg_t                              offsets_wdata;
  retry_ctrl_reg_t                           retry_ctrl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                      word_aligned;
  logic                                      counter_hit;
  logic                                      core_hit;
  logic                                      retry_hit;
  logic                                      window_hit;
  logic                                      ring_hit;
  logic            [           CounterW-1:0] event_read;
  logic            [           CounterW-1:0] core_read;
  read_offsets_t                             retry_value;

  logic            [              CtrlW-1:0] ctrl_q;
  logic            [           IterCapW-1:0] iter_cap_q;
  logic            [             BETA_W-1:0] beta_q;
  logic            [             BETA_W-1:0] beta_c_q;
  logic            [             ONES_W-1:0] erased_threshold_q;
  logic            [          TIMEOUT_W-1:0] round_timeout_q;
  logic            [      RETRY_INDEX_W-1:0] retry_count_q;
  logic            [             ONES_W-1:0] ones_margin_q;
  logic            [APB_DATA_W-1:CplBaseLsb] cpl_base_lo_q;
  logic            [                   31:0] cpl_base_hi_q;
  logic            [       RING_INDEX_W-1:0] cpl_size_q;
  logic            [       RING_INDEX_W-1:0] cpl_head_q;
  logic            [             ESC_ID_W:0] esc_head_q;
  logic            [           NUM_DIES-1:0] cell_type_q;
  logic            [       BLOCK_LOG2_W-1:0] block_rows_q;
  logic            [       BLOCK_LOG2_W-1:0] block_rows_wdata;

  logic            [       RING_INDEX_W-1:0] cpl_tail_prev_q;
  logic                                      cpl_phase_q;
  logic                                      cpl_phase;

  logic            [            IrqBits-1:0] irq_event;
  logic            [            IrqBits-1:0] irq_status_q;
  logic            [            IrqBits-1:0] irq_status_next;
  logic            [            IrqBits-1:0] irq_enable_q;
  logic            [            IrqBits-1:0] irq_enable_next;
  logic                                      irq_q;

  logic                                      counter_clear_q;
  logic            [            AmountW-1:0] counter_amount     [NumCounters];
  logic            [           CounterW-1:0] counter_value      [NumCounters];
  logic            [  $clog2(DP_SRCS+1)-1:0] dp_error_count;

  logic                                      tbl_req_valid_q;
  logic                                      esc_req_valid_q;

  // Locate the address in the map
  assign word_aligned = (addr_q[1:0] == 2'b00);

  // Select the event and core counters side by side, each straight from the
  // address, so the page compares do not sit in front of the wide selects
  always_comb begin
    event_read = '0;
    for (int index = 0; index < NumEventCounters; index++) begin
      if (int'(addr_q[5:2]) == index) event_read = counter_value[index];
    end
    core_read = '0;
    for (int index = 0; index < 2 * NUM_CORES; index++) begin
      if (int'(addr_q[3:2]) == index) core_read = counter_value[NumEventCounters+index];
    end
  end
  assign counter_hit = (addr_q[15:6] == CounterPage) && (int'(addr_q[5:2]) < NumEventCounters);
  assign core_hit = (addr_q[15:4] == CorePage) && (int'(addr_q[3]) < NUM_CORES);

  // Decode the access and gather read data
  always_comb begin
    target     = TARGET_NONE;
    read_only  = 1'b0;
    read_value = '0;
    if (word_aligned) begin
      target = TARGET_REG;
      case (addr_q)
        AddrId: begin
          read_only  = 1'b1;
          read_value = IdValue;
        end
        AddrBuild: begin
          read_only  = 1'b1;
          read_value = BuildValue;
        end
        AddrCtrl: read_value = 32'(ctrl_q);
        AddrIterCap: read_value = 32'(iter_cap_q);
        AddrOffsets: read_value = offsets_reg_t'{beta_c: beta_c_q, beta: beta_q, default: '0};
        AddrErasedThreshold: read_value = 32'(erased_threshold_q);
        AddrRoundTimeout: read_value = round_timeout_q;
        AddrRetryCtrl: begin
          read_value = retry_ctrl_reg_t'{
              ones_margin: ones_margin_q,
              retry_count: retry_count_q,
              default: '0
          };
        end
        AddrCplBaseLo: read_value = {cpl_base_lo_q, CplBaseLsb'(0)};
        AddrCplBaseHi: read_value = cpl_base_hi_q;
        AddrCplSize: read_value = 32'(cpl_size_q);
        AddrCplTail: begin
          read_only  = 1'b1;
          read_value = cpl_tail_reg_t'{phase: cpl_phase, tail: cpl_tail, default: '0};
        end
        AddrCplHead: read_value = 32'(cpl_head_q);
        AddrEscTail: begin
          read_only  = 1'b1;
          read_value = 32'(esc_tail);
        end
        AddrEscHead: read_value = 32'(esc_head_q);
        AddrLlrCommit: read_value = '0;
        AddrIrqStatus: read_value = 32'(irq_status_q);
        AddrIrqEnable: read_value = 32'(irq_enable_q);
        AddrCntClear: read_value = '0;
        AddrCellType: read_value = 32'(cell_type_q);
        AddrFeatures: begin
          read_only  = 1'b1;
          read_value = FeaturesValue;
        end
        AddrBlockRows: read_value = 32'(block_rows_q);
        default: begin
          if (counter_hit) begin
            read_only  = 1'b1;
            read_value = event_read;
          end else if (core_hit) begin
            read_only  = 1'b1;
            read_value = core_read;
          end else if (retry_hit) begin
            read_value = retry_value;
          end else if (window_hit) begin
            target = TARGET_TABLE;
          end else if (ring_hit) begin
            target    = TARGET_RING;
            read_only = 1'b1;
          end else begin
            target = TARGET_NONE;
          end
        end
      endcase
    end
  end

  // Hold an LLR_COMMIT write in wait states while the commit queue is short of room
  assign commit_write = (target == TARGET_REG) && write_q && (addr_q == AddrLlrCommit);

  // Run the bus: take the address in the setup phase, decode it in the first
  // access cycle, complete with a registered PREADY
  // The address arrives a fifth of the period into the setup cycle, too late
  // for the decode and the read select behind it, so every access takes one
  // wait state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_state_q     <= BUS_IDLE;
      target_q        <= TARGET_NONE;
      write_q         <= 1'b0;
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= '0;
      tbl_req_valid_q <= 1'b0;
      esc_req_valid_q <= 1'b0;
    end else begin
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      esc_req_valid_q <= 1'b0;
      case (bus_state_q)
        BUS_IDLE: begin
          if (psel && !penable) begin
            bus_state_q <= BUS_DECODE;
            write_q     <= pwrite;
          end
        end
        BUS_DECODE: begin
          target_q <= target;
          if (target == TARGET_TABLE) begin
            bus_state_q     <= BUS_TABLE_REQ;
            tbl_req_valid_q <= 1'b1;
          end else if (target == TARGET_RING && !write_q) begin
            bus_state_q     <= BUS_RING_RSP;
            esc_req_valid_q <= 1'b1;
          end else if (commit_write && !tbl.commit_room) begin
            bus_state_q <= BUS_COMMIT_WAIT;
          end else begin
            bus_state_q <= BUS_DONE;
            pready_q    <= 1'b1;
            pslverr_q   <= (target == TARGET_NONE) || (write_q && read_only);
            prdata_q    <= (write_q || target == TARGET_NONE) ? '0 : read_value;
          end
        end
        BUS_TABLE_REQ: begin
          if (tbl.req_ready) begin
            bus_state_q     <= BUS_TABLE_RSP;
            tbl_req_valid_q <= 1'b0;
          end
        end
        BUS_TABLE_RSP: begin
          if (tbl.rsp_valid) begin
            bus_state_q <= BUS_DONE;
            pready_q    <= 1'b1;
            pslverr_q   <= tbl.rsp_error;
            prdata_q    <= (write_q || tbl.rsp_error) ? '0 : tbl.rsp_rdata;
          end
        end
        BUS_RING_RSP: begin
          if (esc_rd.rsp_valid) begin
            bus_state_q <= BUS_DONE;
            pready_q    <= 1'b1;
            pslverr_q   <= esc_rd.rsp_error;
            prdata_q    <= esc_rd.rsp_error ? '0 : esc_rd.rsp_rdata;
          end
        end
        BUS_COMMIT_WAIT: begin
          if (tbl.commit_room) begin
            bus_state_q <= BUS_DONE;
            pready_q    <= 1'b1;
            prdata_q    <= '0;
          end
        end
        BUS_DONE: bus_state_q <= BUS_IDLE;
        default:  bus_state_q <= BUS_IDLE;
      endcase
    end
  end

  // Take the address in the setup phase
  always_ff @(posedge clk) begin
    if (bus_state_q == BUS_IDLE && psel && !penable) addr_q <= paddr;
  end

  assign prdata = prdata_q;
  assign pready = pready_q;
  assign pslverr = pslverr_q;

  // Register writes land in the cycle that completes the access
  assign reg_write = (bus_state_q == BUS_DONE) && psel && penable && write_q && !pslverr_q
                   && (target_q == TARGET_REG);

  // View the write data by field
  assign offsets_wdata = offsets_reg_t'(pwdata);
  assign retry_ctrl_wdata = retry_ctrl_reg_t'(pwdata);

  // Store 24 for a block size field above 24
  assign block_rows_wdata = (int'(pwdata[BLOCK_LOG2_W-1:0]) > BLOCK_LOG2_MAX) ?
      BLOCK_LOG2_W'(BLOCK_LOG2_MAX) : pwdata[BLOCK_LOG2_W-1:0];

  // Update the settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q             <= CtrlReset;
      iter_cap_q         <= IterCapReset;
      beta_q             <= BetaReset;
      beta_c_q           <= BetaCReset;
      erased_threshold_q <= ErasedThresholdReset;
      round_timeout_q    <= RoundTimeoutReset;
      retry_count_q      <= RETRY_INDEX_W'(MAX_HARD_RETRIES);
      ones_margin_q      <= '0;
      cpl_base_lo_q      <= '0;
      cpl_base_hi_q      <= '0;
      cpl_size_q         <= CplSizeReset;
      cpl_head_q         <= '0;
      esc_head_q         <= '0;
      irq_enable_q       <= '0;
      cell_type_q        <= '0;
      block_rows_q       <= BLOCK_LOG2_W'(BLOCK_LOG2_RESET);
    end else if (reg_write) begin
      case (addr_q)
        AddrCtrl: ctrl_q <= pwdata[CtrlW-1:0];
        AddrIterCap: iter_cap_q <= pwdata[IterCapW-1:0];
        AddrOffsets: begin
          beta_q   <= offsets_wdata.beta;
          beta_c_q <= offsets_wdata.beta_c;
        end
        AddrErasedThreshold: erased_threshold_q <= pwdata[ONES_W-1:0];
        AddrRoundTimeout: round_timeout_q <= pwdata;
        AddrRetryCtrl: begin
          retry_count_q <= (int'(retry_ctrl_wdata.retry_count) > MAX_HARD_RETRIES) ?
              RETRY_INDEX_W'(MAX_HARD_RETRIES) : retry_ctrl_wdata.retry_count;
          ones_margin_q <= retry_ctrl_wdata.ones_margin;
        end
        AddrCplBaseLo: cpl_base_lo_q <= pwdata[APB_DATA_W-1:CplBaseLsb];
        AddrCplBaseHi: cpl_base_hi_q <= pwdata;
        AddrCplSize: cpl_size_q <= pwdata[RING_INDEX_W-1:0];
        AddrCplHead: cpl_head_q <= pwdata[RING_INDEX_W-1:0];
        AddrEscHead: esc_head_q <= (ESC_ID_W + 1)'(pwdata[EscIndexW-1:0]);
        AddrIrqEnable: irq_enable_q <= pwdata[IrqBits-1:0];
        AddrCellType: cell_type_q <= pwdata[NUM_DIES-1:0];
        AddrBlockRows: block_rows_q <= block_rows_wdata;
        default: ;
      endcase
    end
  end

  // Decode the retry, LLR table and ring windows and drive their requests
  ndb_regs_window #(
      .NUM_DIES       (NUM_DIES),
      .NUM_ESC_ENTRIES(NUM_ESC_ENTRIES)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .addr_q         (addr_q),
      .write_q        (write_q),
      .pwdata         (pwdata),
      .decode         (bus_state_q == BUS_DECODE),
      .reg_write      (reg_write),
      .llr_commit     (reg_write && (addr_q == AddrLlrCommit)),
      .retry_hit      (retry_hit),
      .retry_value    (retry_value),
      .window_hit     (window_hit),
      .ring_hit       (ring_hit),
      .table_req_valid(tbl_req_valid_q),
      .ring_req_valid (esc_req_valid_q),
      .retry          (retry),
      .tbl            (tbl),
      .esc_rd         (esc_rd)
  );

  // Track the ring pass, which flips as the tail wraps to 0. The register
  // resets to 0, so it reads as the inverse of the record phase bit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_tail_prev_q <= '0;
      cpl_phase_q     <= 1'b0;
    end else begin
      cpl_tail_prev_q <= cpl_tail;
      cpl_phase_q     <= cpl_phase;
    end
  end

  assign cpl_phase = cpl_phase_q ^ ((cpl_tail == '0) && (cpl_tail_prev_q != '0));

  // Set status bits from events, clear them by writing 1
  assign irq_event = {
    events.rebuild_failed,
    events.stale_beat || events.stale_response,
    events.miscorrection,
    events.xfer_error || events.nand_error || events.timeout,
    |events.dp_error,
    events.job_escalated,
    events.job_completed
  };

  always_comb begin
    irq_status_next = irq_status_q;
    irq_enable_next = irq_enable_q;
    if (reg_write && addr_q == AddrIrqStatus) begin
      irq_status_next = irq_status_q & ~pwdata[IrqBits-1:0];
    end
    if (reg_write && addr_q == AddrIrqEnable) irq_enable_next = pwdata[IrqBits-1:0];
    irq_status_next = irq_status_next | irq_event;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_q;

  // Count the data-path error sources
  always_comb begin
    dp_error_count = '0;
    for (int source = 0; source < DP_SRCS; source++) begin
      dp_error_count = dp_error_count + $bits(dp_error_count)'(events.dp_error[source]);
    end
  end

  // Increment width of each counter: the error sources counted together, an
  // iteration count, or one event
  function automatic int amount_width(int index);
    if (index == DpErrorCounter) return $bits(dp_error_count);
    if ((index >= NumEventCounters) && ((index - NumEventCounters) % 2 == 1)) return AmountW;
    return 1;
  endfunction

  // Feed the counters
  // Clear the counters a cycle after the write completes. An event taken at
  // the ports reaches its counter a cycle later, so the event dropped is the
  // one taken in the cycle of PREADY.
  always_ff @(posedge clk) begin
    if (!rst_n) counter_clear_q <= 1'b0;
    else counter_clear_q <= reg_write && (addr_q == AddrCntClear) && pwdata[0];
  end

  assign counter_amount[0] = AmountW'(events.job_accepted);
  assign counter_amount[1] = AmountW'(events.job_completed);
  assign counter_amount[2] = AmountW'(events.job_escalated);
  assign counter_amount[3] = AmountW'(events.miscorrection);
  assign counter_amount[4] = AmountW'(events.xfer_error);
  assign counter_amount[5] = AmountW'(events.nand_error);
  assign counter_amount[6] = AmountW'(events.timeout);
  assign counter_amount[7] = AmountW'(events.stale_beat);
  assign counter_amount[8] = AmountW'(events.stale_response);
  assign counter_amount[DpErrorCounter] = AmountW'(dp_error_count);
  assign counter_amount[10] = AmountW'(events.erased_page);
  assign counter_amount[11] = AmountW'(events.round_issued);
  assign counter_amount[12] = AmountW'(events.rebuild_done);
  assign counter_amount[13] = AmountW'(events.rebuild_failed);
  assign counter_amount[14] = AmountW'(events.refit_applied);
  assign counter_amount[15] = AmountW'(events.refit_skipped);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_amount
    assign counter_amount[NumEventCounters+2*core] = AmountW'(events.decode_done[core]);
    assign counter_amount[NumEventCounters+2*core+1] =
        events.decode_done[core] ? events.decode_iterations[core] : '0;
  end

  // Register only the increment bits that an event can set
  for (genvar index = 0; index < NumCounters; index++) begin : g_counter
    localparam int Width = amount_width(index);

    ndb_regs_counter #(
        .WIDTH   (CounterW),
        .AMOUNT_W(Width)
    ) u_counter (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (counter_clear_q),
        .amount(counter_amount[index][Width-1:0]),
        .value (counter_value[index])
    );
  end

  // Present the settings
  assign cfg.dec.iter_cap = ITER_W'(iter_cap_q) + 1'b1;
  assign cfg.dec.cn_mode = cn_mode_e'(ctrl_q[0]);
  assign cfg.dec.beta = beta_q;
  assign cfg.dec.beta_c = beta_c_q;
  assign cfg.soft_en = ctrl_q[1];
  assign cfg.soft4_en = ctrl_q[3];
  assign cfg.rebuild_en = ctrl_q[2];
  assign cfg.nbr_en = ctrl_q[4];
  assign cfg.block_log2 = block_rows_q;
  assign cfg.erased_threshold = erased_threshold_q;
  assign cfg.round_timeout = round_timeout_q;
  assign cfg.retry_count = retry_count_q;
  assign cfg.ones_margin = ones_margin_q;
  assign cfg.cpl_base = {cpl_base_hi_q, cpl_base_lo_q, 4'd0};
  assign cfg.cpl_size = cpl_size_q;
  assign cfg.cpl_head = cpl_head_q;
  assign cfg.esc_head = esc_head_q;

  // Present the cell types, dies past the build as TLC
  // A write lands at the end of its PREADY cycle, so a job accepted in that
  // cycle still samples the old value of CELL_TYPE, CTRL and BLOCK_ROWS, as
  // the register map requires.
  assign cfg.cell_type = MAX_DIES'(cell_type_q);

endmodule
