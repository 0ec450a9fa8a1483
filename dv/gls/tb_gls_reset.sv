// Netlist reset check

module tb_gls_reset;
  import ndb_pkg::*;

  // Cycles run after reset, past the LLR table walk of the large build
  localparam int unsigned SettleCycles = 400;
  localparam int unsigned AccessLimit = 400;

  localparam logic [APB_ADDR_W-1:0] AddrId = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] AddrCtrl = 16'h0008;
  localparam logic [APB_DATA_W-1:0] ResetId = 32'h4E44_4201;
  localparam logic [APB_DATA_W-1:0] ResetCtrl = 32'h0000_0006;

  logic clk = 1'b0;
  always #1ns clk = !clk;

  logic                   rst_n;

  logic                   job_valid;
  logic                   job_ready;
  logic [ HOST_TAG_W-1:0] job_host_tag;
  logic [      DIE_W-1:0] job_die;
  logic [      ROW_W-1:0] job_row;
  logic [ CW_INDEX_W-1:0] job_cw_index;
  logic [PAGE_TYPE_W-1:0] job_page_type;
  logic [      LBA_W-1:0] job_lba;
  logic [  APP_TAG_W-1:0] job_app_tag;
  logic [  APP_TAG_W-1:0] job_app_mask;
  logic [HOST_ADDR_W-1:0] job_data_addr;
  logic [HOST_ADDR_W-1:0] job_meta_addr;
  logic [   STRIPE_W-1:0] job_stripe_mask;
  logic [      DIE_W-1:0] job_parity_die;
  logic                   job_rebuild_en;

  logic                   rd_req_valid;
  logic [      TAG_W-1:0] rd_req_tag;
  logic [      DIE_W-1:0] rd_req_die;
  logic [      ROW_W-1:0] rd_req_row;
  logic [ CW_INDEX_W-1:0] rd_req_cw_index;
  logic [PAGE_TYPE_W-1:0] rd_req_page_type;
  logic                   rd_req_qlc;
  logic [  OFFSETS_W-1:0] rd_req_offsets;
  logic [    SENSE_W-1:0] rd_req_sense_count;
  logic                   rd_req_neighbor;
  logic                   rd_credit;

  logic                   rd_rsp_valid;
  logic                   rd_rsp_ready;
  logic [      TAG_W-1:0] rd_rsp_tag;
  logic [            1:0] rd_rsp_status;

  logic                   sense_tvalid;
  logic                   sense_tready;
  logic [AXIS_DATA_W-1:0] sense_tdata;
  logic                   sense_tlast;
  logic [      TAG_W-1:0] sense_tid;
  logic [AXIS_USER_W-1:0] sense_tuser;

  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [   AXI_ID_W-1:0] m_axi_awid;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [ AXI_STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [   AXI_ID_W-1:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;

  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [ APB_ADDR_W-1:0] paddr;
  logic [ APB_DATA_W-1:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;

  ndb_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_host_tag      (job_host_tag),
      .job_die           (job_die),
      .job_row           (job_row),
      .job_cw_index      (job_cw_index),
      .job_page_type     (job_page_type),
      .job_lba           (job_lba),
      .job_app_tag       (job_app_tag),
      .job_app_mask      (job_app_mask),
      .job_data_addr     (job_data_addr),
      .job_meta_addr     (job_meta_addr),
      .job_stripe_mask   (job_stripe_mask),
      .job_parity_die    (job_parity_die),
      .job_rebuild_en    (job_rebuild_en),
      .rd_req_valid      (rd_req_valid),
      .rd_req_tag        (rd_req_tag),
      .rd_req_die        (rd_req_die),
      .rd_req_row        (rd_req_row),
      .rd_req_cw_index   (rd_req_cw_index),
      .rd_req_page_type  (rd_req_page_type),
      .rd_req_qlc        (rd_req_qlc),
      .rd_req_offsets    (rd_req_offsets),
      .rd_req_sense_count(rd_req_sense_count),
      .rd_req_neighbor   (rd_req_neighbor),
      .rd_credit         (rd_credit),
      .rd_rsp_valid      (rd_rsp_valid),
      .rd_rsp_ready      (rd_rsp_ready),
      .rd_rsp_tag        (rd_rsp_tag),
      .rd_rsp_status     (rd_rsp_status),
      .sense_tvalid      (sense_tvalid),
      .sense_tready      (sense_tready),
      .sense_tdata       (sense_tdata),
      .sense_tlast       (sense_tlast),
      .sense_tid         (sense_tid),
      .sense_tuser       (sense_tuser),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq)
  );

  // Control outputs, and the handshake outputs among them that reset holds low
  typedef enum int unsigned {
    O_JOB_READY,
    O_RD_REQ_VALID,
    O_RD_RSP_READY,
    O_SENSE_TREADY,
    O_AWVALID,
    O_WVALID,
    O_BREADY,
    O_PREADY,
    O_IRQ,
    O_PSLVERR,
    O_COUNT
  } control_e;

  localparam int unsigned HeldLowCount = O_PSLVERR;

  logic [O_COUNT-1:0] control;
  assign control = {
    pslverr,
    irq,
    pready,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid,
    sense_tready,
    rd_rsp_ready,
    rd_req_valid,
    job_ready
  };

  // Data outputs, reported but not required to be known
  logic [TAG_W+DIE_W+ROW_W+CW_INDEX_W+PAGE_TYPE_W+1+OFFSETS_W+SENSE_W+1-1:0] request_data;
  logic [AXI_ID_W+AXI_ADDR_W+8+3+2+4+3-1:0] address_data;
  logic [AXI_DATA_W+AXI_STRB_W:0] write_data;
  assign request_data = {
    rd_req_tag,
    rd_req_die,
    rd_req_row,
    rd_req_cw_index,
    rd_req_page_type,
    rd_req_qlc,
    rd_req_offsets,
    rd_req_sense_count,
    rd_req_neighbor
  };
  assign address_data = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  assign write_data = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned reset_cycles;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic string control_name(int unsigned index);
    control_e name = control_e'(index);
    return name.name();
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Require the handshake outputs and irq low
  function automatic void check_held_low(string when);
    for (int unsigned k = 0; k < HeldLowCount; k++) begin
      if (control[k] !== 1'b0) fail($sformatf("%s is %b %s", control_name(k), control[k], when));
    end
  endfunction

  // Require every control output to be 0 or 1
  function automatic void check_known(string when);
    for (int unsigned k = 0; k < O_COUNT; k++) begin
      if ($isunknown(control[k])) fail($sformatf("%s is %b %s", control_name(k), control[k], when));
    end
  endfunction

  // Count unknown bits of the data outputs
  function automatic int unsigned unknown_bits(logic [1023:0] value, int unsigned width);
    int unsigned count = 0;
    for (int unsigned b = 0; b < width; b++) if ($isunknown(value[b])) count++;
    return count;
  endfunction

  // Offer a transfer on every input port, with known data
  task automatic offer_everything();
    job_valid = 1'b1;
    job_host_tag = HOST_TAG_W'($urandom);
    job_die = '0;
    job_row = ROW_W'($urandom);
    job_cw_index = '0;
    job_page_type = '0;
    job_lba = {$urandom, $urandom};
    job_app_tag = APP_TAG_W'($urandom);
    job_app_mask = '1;
    job_data_addr = {$urandom, $urandom} & ~HOST_ADDR_W'(15);
    job_meta_addr = {$urandom, $urandom} & ~HOST_ADDR_W'(15);
    job_stripe_mask = '0;
    job_parity_die = '0;
    job_rebuild_en = 1'b0;
    rd_credit = 1'b1;
    rd_rsp_valid = 1'b1;
    rd_rsp_tag = TAG_W'($urandom);
    rd_rsp_status = '0;
    sense_tvalid = 1'b1;
    sense_tdata = {$urandom, $urandom, $urandom, $urandom};
    sense_tlast = 1'b1;
    sense_tid = TAG_W'($urandom);
    sense_tuser = '0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bvalid = 1'b1;
    m_axi_bid = AXI_ID_W'($urandom);
    m_axi_bresp = '0;
    psel = 1'b1;
    penable = 1'b1;
    pwrite = 1'b1;
    paddr = AddrCtrl;
    pwdata = $urandom;
    pstrb = '1;
    pprot = '0;
  endtask

  // Take every valid down, and keep the host ready
  task automatic go_idle();
    job_valid = 1'b0;
    rd_credit = 1'b0;
    rd_rsp_valid = 1'b0;
    sense_tvalid = 1'b0;
    m_axi_bvalid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // Read one register and compare it with its reset value
  task automatic read_register(logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] expected,
                               string name);
    int unsigned waited = 0;
    @(posedge clk);
    #500ps;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    @(posedge clk);
    #500ps;
    penable = 1'b1;

    // Sample the access in the middle of each cycle, where PREADY is settled
    forever begin
      @(negedge clk);
      check_known($sformatf("in the read of %s", name));
      if (pready === 1'b1 || waited == AccessLimit) break;
      waited++;
    end
    if (pready !== 1'b1) fail($sformatf("no PREADY in %0d cycles of the read of %s", waited, name));
    else if (pslverr !== 1'b0) fail($sformatf("PSLVERR %b in the read of %s", pslverr, name));
    else if (prdata !== expected)
      fail($sformatf("%s reads %h, reset value %h", name, prdata, expected));
    else
      $display(
          "tb_gls_reset: cycle %0d, %s reads %h after %0d wait states", cycle, name, prdata, waited
      );
    @(posedge clk);
    #500ps;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Inputs change half a nanosecond after each edge and outputs are checked a
  // nanosecond later, so the zero-delay netlist never races the testbench.
  initial begin : main
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (reset_cycles == 0) begin
      $error("reset_cycles must be at least 1");
      $fatal(1, "bad plusarg");
    end
    $display("tb_gls_reset: reset held for %0d cycles from an unknown state", reset_cycles);

    rst_n = 1'b0;
    offer_everything();

    // Report the outputs before the first edge, which no synchronous reset controls
    #1500ps;
    for (int unsigned k = 0; k < O_COUNT; k++)
    $display("tb_gls_reset: before the first edge %s is %b", control_name(k), control[k]);

    // Hold reset with a transfer offered on every port
    for (int unsigned edge_count = 1; edge_count <= reset_cycles; edge_count++) begin
      @(posedge clk);
      #250ps;
      check_held_low($sformatf("after reset edge %0d", edge_count));
      #250ps;
      if (edge_count == reset_cycles) begin
        rst_n = 1'b1;
        go_idle();
      end else begin
        offer_everything();
      end
      #1ns;
      if (edge_count == reset_cycles) check_known("in the first cycle after reset");
      else check_held_low($sformatf("after reset edge %0d", edge_count));
    end
    $display("tb_gls_reset: cycle %0d, reset released, %0d errors so far", cycle, errors);

    // Watch the idle block settle
    for (int unsigned settle = 0; settle < SettleCycles; settle++) begin
      @(posedge clk);
      #1500ps;
      check_known($sformatf("%0d cycles after reset", settle + 1));
    end
    $display("tb_gls_reset: cycle %0d, %0d idle cycles after reset checked", cycle, SettleCycles);
    $display(
        "tb_gls_reset: unknown data output bits: %0d of the read request, %0d of the write address, %0d of the write data, %0d of PRDATA",
        unknown_bits(1024'(request_data), $bits(request_data)), unknown_bits(
        1024'(address_data), $bits(address_data)), unknown_bits(
        1024'(write_data), $bits(write_data)), unknown_bits(1024'(prdata), $bits(prdata)));

    // Read two registers through the netlist
    read_register(AddrId, ResetId, "ID");
    read_register(AddrCtrl, ResetCtrl, "CTRL");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1, "reset check failed");
  end

endmodule
