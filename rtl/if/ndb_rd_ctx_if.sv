// Read context set-up and plane events
interface ndb_rd_ctx_if;
  import ndb_pkg::*;

  // Open a context when its request is sent
  logic                            open_valid;
  ctx_id_t                         open_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  // The ingress takes each round's generation from the live contexts, so only
  // the bound checkers read the generation of an open and the close
  gen_t                            open_gen;
  /* verilator lint_on UNUSEDSIGNAL */
  sense_count_e                    open_sense;
  logic                            open_nbr;
  pbuf_id_t     [  MAX_PLANES-1:0] open_pbuf;
  job_id_t                         open_job;

  // Close a context when its round ends
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            close_valid;
  ctx_id_t                         close_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Plane finished or failed. Level PLANE_NEIGHBOR reports the neighbor
  // plane's zeros count and erased verdict.
  logic                            evt_valid;
  ctx_id_t                         evt_ctx;
  gen_t                            evt_gen;
  logic         [     LEVEL_W-1:0] evt_level;
  xfer_status_e                    evt_status;
  logic         [      ONES_W-1:0] evt_ones;
  logic         [      ONES_W-1:0] evt_zeros;
  logic                            evt_erased;

  // Rounds that still take the items of the port cycle four cycles back,
  // and the generation of each context
  logic         [MAX_READ_CTX-1:0] live;
  gen_t         [MAX_READ_CTX-1:0] live_gen;

  modport seq(
      output open_valid, open_ctx, open_gen, open_sense, open_nbr, open_pbuf, open_job,
      output close_valid, close_ctx,
      input evt_valid, evt_ctx, evt_gen, evt_level, evt_status, evt_ones, evt_zeros, evt_erased,
      output live, live_gen
  );

  modport ingress(
      input open_valid, open_ctx, open_gen, open_sense, open_nbr, open_pbuf, open_job,
      output evt_valid, evt_ctx, evt_gen, evt_level, evt_status, evt_ones, evt_zeros, evt_erased,
      input live, live_gen
  );
endinterface
