// Decode control, stop rule and result

module ndb_dec_ctrl
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Start and result
    input  logic                           start_valid,
    input  bank_id_t                       start_llr_bank,
    input  bank_id_t                       start_hd_bank,
    input  dec_cfg_t                       start_cfg,
    input  job_id_t                        start_job,
    output logic                           start_ready,
    output logic                           start,
    output dec_cfg_t                       cfg,
    output bank_id_t                       llr_bank,
    output bank_id_t                       hd_bank,
    output logic                           done_valid,
    output job_id_t                        done_job,
    output dec_result_t                    done_result,
    output logic                           llr_done,
    // Events of the datapath
    input  logic                           iter_start,
    input  logic        [      ITER_W-1:0] read_iter,
    input  logic                           llr_consumed,
    input  logic                           llr_error,
    input  logic                           layer_written,
    input  logic                           layer_valid,
    input  logic                           layer_zero,
    input  logic                           layer_flip,
    input  layer_tag_t                     layer_tag,
    input  logic                           check_valid,
    input  logic        [    WEIGHT_W-1:0] check_weight,
    input  logic                           read_busy,
    input  logic                           write_busy,
    // Decode end
    output logic                           halt,
    output logic        [WR_GO_COPIES-1:0] wr_halt,
    output logic                           stop_valid,
    output logic        [       SEQ_W-1:0] stop_seq,
    output logic                           abort
);

  import ndb_code_pkg::*;

  localparam int unsigned TimeW = 16;
  localparam int unsigned RunW = 4;

  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StDrain
  } state_e;

  state_e                state;
  job_id_t               job;
  logic    [  TimeW-1:0] now;
  logic    [  TimeW-1:0] iter_begin;
  logic    [  TimeW-1:0] iter_begin_prev;
  logic    [ ITER_W-1:0] iter_current;
  logic    [  TimeW-1:0] last_write_time;
  logic    [CYCLE_W-1:0] max_cycles;
  logic    [   RunW-1:0] zero_run;
  logic    [   RunW-1:0] zero_run_next;
  logic                  writes_complete;
  logic    [LAYER_W-1:0] check_layers;
  logic    [ SYND_W-1:0] check_sum;
  logic                  llr_done_sent;
  logic    [  COL_W-1:0] llr_count;
  logic                  converged;
  logic                  dp_error;
  logic    [ ITER_W-1:0] iterations;
  logic    [ SYND_W-1:0] synd_weight;
  logic                  running;
  logic                  finish;
  logic    [  TimeW-1:0] final_begin;
  logic    [  TimeW-1:0] final_span;
  logic    [  TimeW-1:0] iter_span;
  logic    [ ITER_W-1:0] cap;

  // Clamp the iteration cap to 1..32
  function automatic logic [ITER_W-1:0] clamp_cap(logic [ITER_W-1:0] value);
    if (value == '0) return ITER_W'(1);
    if (value > ITER_W'(MAX_ITER)) return ITER_W'(MAX_ITER);
    return value;
  endfunction

  function automatic logic [CYCLE_W-1:0] sat_cycles(logic [TimeW-1:0] value);
    return (value > TimeW'({CYCLE_W{1'b1}})) ? '1 : CYCLE_W'(value);
  endfunction

  assign start   = start_valid && start_ready;
  assign running = (state == StRun);
  assign cap     = cfg.iter_cap;

  // Accept a decode when idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= StIdle;
      start_ready <= 1'b0;
      done_valid  <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      case (state)
        StIdle: begin
          start_ready <= 1'b1;
          if (start) begin
            state       <= StRun;
            start_ready <= 1'b0;
          end
        end
        StRun: begin
          if (finish) state <= StDrain;
        end
        default: begin
          if (!read_busy && !write_busy) begin
            state      <= StIdle;
            done_valid <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      job          <= start_job;
      llr_bank     <= start_llr_bank;
      hd_bank      <= start_hd_bank;
      cfg          <= start_cfg;
      cfg.iter_cap <= clamp_cap(start_cfg.iter_cap);
    end
  end

  // Count the stop rule's run of clean layers across iterations
  assign zero_run_next = (layer_zero && !layer_flip) ? zero_run + 1'b1 : '0;

  // Measure iteration lengths
  assign iter_span = now - iter_begin;
  assign final_begin = (layer_tag.iter == iter_current) ? iter_begin : iter_begin_prev;
  assign final_span = last_write_time + 1'b1 - final_begin;

  // End the decode on a stop, a finished check pass or a data-path error
  always_comb begin
    finish = 1'b0;
    if (running) begin
      if (llr_error) finish = 1'b1;
      else if (layer_valid && (zero_run_next == RunW'(CODE_LAYERS))) finish = 1'b1;
      else if (writes_complete && (check_layers == LAYER_W'(CODE_LAYERS))) finish = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      now             <= '0;
      iter_begin      <= '0;
      iter_begin_prev <= '0;
      iter_current    <= '0;
      last_write_time <= '0;
      max_cycles      <= '0;
      zero_run        <= '0;
      writes_complete <= 1'b0;
      check_layers    <= '0;
      check_sum       <= '0;
      halt            <= 1'b0;
      stop_valid      <= 1'b0;
      stop_seq        <= '0;
      abort           <= 1'b0;
      converged       <= 1'b0;
      dp_error        <= 1'b0;
      iterations      <= '0;
      synd_weight     <= '0;
    end else begin
      now <= now + 1'b1;

      if (iter_start) begin
        iter_begin      <= now;
        iter_begin_prev <= iter_begin;
        iter_current    <= read_iter;
        if (read_iter != '0 && sat_cycles(iter_span) > max_cycles)
          max_cycles <= sat_cycles(iter_span);
      end

      if (layer_written) last_write_time <= now;

      if (running && layer_valid) zero_run <= zero_run_next;

      if (running && layer_valid && layer_tag.iter_end && (layer_tag.iter + 1'b1 == cap)) begin
        writes_complete <= 1'b1;
        if (sat_cycles(final_span) > max_cycles) max_cycles <= sat_cycles(final_span);
      end

      if (running && check_valid) begin
        check_layers <= check_layers + 1'b1;
        check_sum    <= check_sum + SYND_W'(check_weight);
      end

      // Record the outcome once
      if (finish) begin
        halt <= 1'b1;
        if (llr_error) begin
          abort      <= 1'b1;
          dp_error   <= 1'b1;
          iterations <= read_iter + 1'b1;
          if (sat_cycles(iter_span) > max_cycles) max_cycles <= sat_cycles(iter_span);
        end else if (layer_valid && (zero_run_next == RunW'(CODE_LAYERS))) begin
          stop_valid <= 1'b1;
          stop_seq   <= layer_tag.seq;
          converged  <= 1'b1;
          iterations <= layer_tag.iter + 1'b1;
          if (sat_cycles(final_span) > max_cycles) max_cycles <= sat_cycles(final_span);
        end else begin
          converged   <= (check_sum == '0);
          iterations  <= cap;
          synd_weight <= check_sum;
        end
      end
    end
  end

  // Copy the halt for each enable group of the write sequencer
  for (genvar copy = 0; copy < WR_GO_COPIES; copy++) begin : g_wr_halt
    (* keep *) logic halt_copy;

    always_ff @(posedge clk) begin
      if (!rst_n || start) halt_copy <= 1'b0;
      else if (finish) halt_copy <= 1'b1;
    end

    assign wr_halt[copy] = halt_copy;
  end

  // Release the LLR bank after its last column, or at the end of a decode that stopped early
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr_done      <= 1'b0;
      llr_done_sent <= 1'b0;
      llr_count     <= '0;
    end else if (start) begin
      llr_done      <= 1'b0;
      llr_done_sent <= 1'b0;
      llr_count     <= '0;
    end else begin
      llr_done <= 1'b0;
      if (llr_consumed) llr_count <= llr_count + 1'b1;
      if (!llr_done_sent && ((llr_consumed && (llr_count == COL_W'(CODE_COLUMNS - 1)))
          || ((state == StDrain) && !read_busy && !write_busy))) begin
        llr_done      <= 1'b1;
        llr_done_sent <= 1'b1;
      end
    end
  end

  assign done_job = job;
  assign done_result = '{
          converged: converged,
          dp_error: dp_error,
          iterations: iterations,
          synd_weight: synd_weight,
          max_iter_cycles: max_cycles
      };

endmodule
