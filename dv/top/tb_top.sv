// Top-level testbench

module tb_top #(
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_JOBS = 64,
    parameter int unsigned NUM_DIES = 16,
    parameter int unsigned NUM_READ_CTX = 16,
    parameter int unsigned NUM_PLANE_BUFS = 16,
    parameter int unsigned NUM_ESC_ENTRIES = 16
);
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;
  import ndb_top_rebuild_tests_pkg::*;
  import ndb_top_cover_tests_pkg::*;
  import ndb_top_soft4_tests_pkg::*;
  import ndb_top_table_tests_pkg::*;
  import ndb_top_random_tests_pkg::*;
  import ndb_top_misc_tests_pkg::*;
  import ndb_top_offsets_tests_pkg::*;
  import ndb_top_qlc_tests_pkg::*;
  import ndb_top_qlc_tables_tests_pkg::*;
  import ndb_top_nbr_tests_pkg::*;
  import ndb_top_nbr_race_tests_pkg::*;
  import ndb_top_nbr_random_tests_pkg::*;
  import ndb_top_round_tests_pkg::*;
  import ndb_top_bank_tests_pkg::*;

  logic clk = 0;
  always #1ns clk = !clk;

  ndb_tb_ctrl_if ctrl (.clk(clk));
  ndb_tb_job_if job (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ndb_tb_chan_if chan (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ndb_tb_axi_if axi (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ndb_tb_apb_if apb (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  // Inputs start idle, so the block sees no transfer before the models run
  initial begin
    ctrl.rst_n = 0;
    job.valid = 0;
    chan.credit = 0;
    chan.rsp_valid = 0;
    chan.tvalid = 0;
    axi.awready = 0;
    axi.wready = 0;
    axi.bvalid = 0;
    apb.psel = 0;
    apb.penable = 0;
  end

  ndb_top #(
      .NUM_CORES(NUM_CORES),
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES),
      .NUM_READ_CTX(NUM_READ_CTX),
      .NUM_PLANE_BUFS(NUM_PLANE_BUFS),
      .NUM_ESC_ENTRIES(NUM_ESC_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(ctrl.rst_n),
      .job_valid(job.valid),
      .job_ready(job.ready),
      .job_host_tag(job.host_tag),
      .job_die(job.die),
      .job_row(job.row),
      .job_cw_index(job.cw_index),
      .job_page_type(job.page_type),
      .job_lba(job.lba),
      .job_app_tag(job.app_tag),
      .job_app_mask(job.app_mask),
      .job_data_addr(job.data_addr),
      .job_meta_addr(job.meta_addr),
      .job_stripe_mask(job.stripe_mask),
      .job_parity_die(job.parity_die),
      .job_rebuild_en(job.rebuild_en),
      .rd_req_valid(chan.req_valid),
      .rd_req_tag(chan.req_tag),
      .rd_req_die(chan.req_die),
      .rd_req_row(chan.req_row),
      .rd_req_cw_index(chan.req_cw_index),
      .rd_req_page_type(chan.req_page_type),
      .rd_req_qlc(chan.req_qlc),
      .rd_req_offsets(chan.req_offsets),
      .rd_req_sense_count(chan.req_sense_count),
      .rd_req_neighbor(chan.req_neighbor),
      .rd_credit(chan.credit),
      .rd_rsp_valid(chan.rsp_valid),
      .rd_rsp_ready(chan.rsp_ready),
      .rd_rsp_tag(chan.rsp_tag),
      .rd_rsp_status(chan.rsp_status),
      .sense_tvalid(chan.tvalid),
      .sense_tready(chan.tready),
      .sense_tdata(chan.tdata),
      .sense_tlast(chan.tlast),
      .sense_tid(chan.tid),
      .sense_tuser(chan.tuser),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_awid(axi.awid),
      .m_axi_awaddr(axi.awaddr),
      .m_axi_awlen(axi.awlen),
      .m_axi_awsize(axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot(axi.awprot),
      .m_axi_wvalid(axi.wvalid),
      .m_axi_wready(axi.wready),
      .m_axi_wdata(axi.wdata),
      .m_axi_wstrb(axi.wstrb),
      .m_axi_wlast(axi.wlast),
      .m_axi_bvalid(axi.bvalid),
      .m_axi_bready(axi.bready),
      .m_axi_bid(axi.bid),
      .m_axi_bresp(axi.bresp),
      .psel(apb.psel),
      .penable(apb.penable),
      .pwrite(apb.pwrite),
      .paddr(apb.paddr),
      .pwdata(apb.pwdata),
      .pstrb(apb.pstrb),
      .pprot(apb.pprot),
      .prdata(apb.prdata),
      .pready(apb.pready),
      .pslverr(apb.pslverr),
      .irq(apb.irq)
  );

  // Port rules that hold in every test
  // The reset checks skip the first edge of every reset, the power-up one
  // included, because outputs follow a synchronous reset one edge late. The
  // delayed copy starts high so that random initial state cannot arm them early.
  logic rst_q = 1'b1;
  always @(posedge clk) rst_q <= ctrl.rst_n;

  a_quiet_in_reset :
  assert property (@(posedge clk) !ctrl.rst_n && !rst_q |->
      !(job.ready || chan.req_valid || chan.rsp_ready || chan.tready || axi.awvalid || axi.wvalid ||
        axi.bready || apb.pready || apb.irq))
  else $error("a valid, ready or irq output is high in reset");

  // The first cycle after reset is checked by the reset test, which offers a
  // response and a beat in it
  a_ready_out_of_reset :
  assert property (@(posedge clk) ctrl.rst_n && rst_q |-> chan.rsp_ready && chan.tready)
  else $error("rd_rsp_ready or sense_tready low out of reset");

  a_job_ready_first_cycle :
  assert property (@(posedge clk) ctrl.rst_n && !rst_q |-> job.ready)
  else $error("job_ready low in the first cycle after reset");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) axi.awvalid && !axi.awready |=>
      axi.awvalid && $stable(
      {axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst, axi.awcache, axi.awprot}
  ))
  else $error("write address withdrawn or changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) axi.wvalid && !axi.wready |=>
      axi.wvalid && $stable(
      {axi.wdata, axi.wstrb, axi.wlast}
  ))
  else $error("write data withdrawn or changed before WREADY");

  a_req_known :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) !$isunknown(
      chan.req_valid
  ) && !$isunknown(
      axi.awvalid
  ) && !$isunknown(
      axi.wvalid
  ) && !$isunknown(
      job.ready
  ) && !$isunknown(
      apb.irq
  ))
  else $error("a control output is unknown");

  a_pready_known :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) apb.psel && apb.penable |-> !$isunknown(
      apb.pready
  ))
  else $error("PREADY unknown during an access");

  // Fault injectors of the rebuild tests, idle unless a test arms them
  // They force nets inside the design, which a netlist does not keep.
`ifndef NDB_GATE_LEVEL
  tb_rb_fault rb_fault (.clk(clk));
  tb_rb_buffer_fault rb_buffer_fault (.clk(clk));
  tb_tbl_fault tbl_fault (.clk(clk));
  tb_counter_fault #(.NUM_CORES(NUM_CORES)) counter_fault (.clk(clk));
  tb_dp_fault #(
      .NUM_CORES(NUM_CORES),
      .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
  ) dp_fault (
      .clk(clk)
  );
`endif

  initial begin : main
    ndb_top_env env;
    ndb_top_tests tests;
    ndb_top_rebuild_tests rebuild_tests;
    ndb_top_cover_tests cover_tests;
    ndb_top_soft4_tests soft4_tests;
    ndb_top_table_tests table_tests;
    ndb_top_random_tests random_tests;
    ndb_top_misc_tests misc_tests;
    ndb_top_offsets_tests offsets_tests;
    ndb_top_qlc_tests qlc_tests;
    ndb_top_qlc_tables_tests qlc_tables_tests;
    ndb_top_nbr_tests nbr_tests;
    ndb_top_nbr_random_tests nbr_random_tests;
    ndb_top_nbr_race_tests nbr_race_tests;
    ndb_top_round_tests round_tests;
    ndb_top_bank_tests bank_tests;
    int unsigned seed;
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "hard_one";
    $display("tb_top: test %s, seed %0d, %0d cores, %0d jobs, %0d dies", test_name, seed,
             NUM_CORES, NUM_JOBS, NUM_DIES);
    env = new(
        ctrl,
        job,
        chan,
        axi,
        apb,
        NUM_CORES,
        NUM_JOBS,
        NUM_DIES,
        NUM_READ_CTX,
        NUM_ESC_ENTRIES,
        seed
    );
    if ($test$plusargs("verbose")) env.sb.verbose = 1;
    env.sb.num_pbufs = NUM_PLANE_BUFS;
    env.sb.num_ctx   = NUM_READ_CTX;
    if (ndb_top_round_tests::handles(test_name)) begin
      round_tests = new(env);
      round_tests.run_test(test_name);
    end else if (ndb_top_bank_tests::handles(test_name)) begin
      bank_tests = new(env);
      bank_tests.run_test(test_name);
    end else if (ndb_top_nbr_tests::handles(test_name)) begin
      nbr_tests = new(env);
      nbr_tests.run_test(test_name);
    end else if (ndb_top_nbr_race_tests::handles(test_name)) begin
      nbr_race_tests = new(env);
      nbr_race_tests.run_test(test_name);
    end else if (ndb_top_nbr_random_tests::handles(test_name)) begin
      nbr_random_tests = new(env);
      nbr_random_tests.run_test(test_name);
    end else if (ndb_top_qlc_tests::handles(test_name)) begin
      qlc_tests = new(env);
      qlc_tests.run_test(test_name);
    end else if (ndb_top_qlc_tables_tests::handles(test_name)) begin
      qlc_tables_tests = new(env);
      qlc_tables_tests.run_test(test_name);
    end else if (ndb_top_offsets_tests::handles(test_name)) begin
      offsets_tests = new(env);
      offsets_tests.run_test(test_name);
    end else if (ndb_top_random_tests::handles(test_name)) begin
      random_tests = new(env);
      random_tests.run_test(test_name);
    end else if (ndb_top_misc_tests::handles(test_name)) begin
      misc_tests = new(env);
      misc_tests.run_test(test_name);
    end else if (ndb_top_table_tests::handles(test_name)) begin
      table_tests = new(env);
      table_tests.run_test(test_name);
    end else if (ndb_top_soft4_tests::handles(test_name)) begin
      soft4_tests = new(env);
      soft4_tests.run_test(test_name);
    end else if (ndb_top_cover_tests::handles(test_name)) begin
      cover_tests = new(env);
      cover_tests.run_test(test_name);
    end else if (ndb_top_rebuild_tests::handles(test_name)) begin
      rebuild_tests = new(env);
      rebuild_tests.run_test(test_name);
    end else begin
      tests = new(env);
      tests.run_test(test_name);
    end
  end

endmodule
