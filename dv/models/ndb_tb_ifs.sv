// Testbench port bundles

// Clock and reset
interface ndb_tb_ctrl_if (
    input logic clk
);
  logic rst_n;
endinterface

// Job port
interface ndb_tb_job_if (
    input logic clk,
    input logic rst_n
);
  import ndb_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [ HOST_TAG_W-1:0] host_tag;
  logic [      DIE_W-1:0] die;
  logic [      ROW_W-1:0] row;
  logic [ CW_INDEX_W-1:0] cw_index;
  logic [PAGE_TYPE_W-1:0] page_type;
  logic [      LBA_W-1:0] lba;
  logic [  APP_TAG_W-1:0] app_tag;
  logic [  APP_TAG_W-1:0] app_mask;
  logic [HOST_ADDR_W-1:0] data_addr;
  logic [HOST_ADDR_W-1:0] meta_addr;
  logic [   STRIPE_W-1:0] stripe_mask;
  logic [      DIE_W-1:0] parity_die;
  logic                   rebuild_en;
endinterface

// Channel controller side: requests, credits, responses and sense stream
interface ndb_tb_chan_if (
    input logic clk,
    input logic rst_n
);
  import ndb_pkg::*;

  logic                   req_valid;
  logic [      TAG_W-1:0] req_tag;
  logic [      DIE_W-1:0] req_die;
  logic [      ROW_W-1:0] req_row;
  logic [ CW_INDEX_W-1:0] req_cw_index;
  logic [PAGE_TYPE_W-1:0] req_page_type;
  logic                   req_qlc;
  logic [  OFFSETS_W-1:0] req_offsets;
  logic [    SENSE_W-1:0] req_sense_count;
  logic                   req_neighbor;
  logic                   credit;

  logic                   rsp_valid;
  logic                   rsp_ready;
  logic [      TAG_W-1:0] rsp_tag;
  logic [            1:0] rsp_status;

  logic                   tvalid;
  logic                   tready;
  logic [AXIS_DATA_W-1:0] tdata;
  logic                   tlast;
  logic [      TAG_W-1:0] tid;
  logic [AXIS_USER_W-1:0] tuser;
endinterface

// Host write bus
interface ndb_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  import ndb_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
endinterface

// Register bus and interrupt
interface ndb_tb_apb_if (
    input logic clk,
    input logic rst_n
);
  import ndb_pkg::*;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
endinterface
