module bnc_dma
  import bnc_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  user_cfg_t [NUM_USERS-1:0] i_users,
    input  logic [DMA_WRITERS-1:0] i_wr_req_valid,
    output logic [DMA_WRITERS-1:0] o_wr_req_ready,
    input  dma_req_t [DMA_WRITERS-1:0] i_wr_req,
    input  logic [DMA_WRITERS-1:0] i_wr_data_valid,
    output logic [DMA_WRITERS-1:0] o_wr_data_ready,
    input  dma_wdata_t [DMA_WRITERS-1:0] i_wr_data,
    input  logic i_rd_req_valid,
    output logic o_rd_req_ready,
    input  dma_req_t i_rd_req,
    output logic o_rd_data_valid,
    input  logic i_rd_data_ready,
    output dma_rdata_t o_rd_data,
    output logic o_done_valid,
    output dma_done_t o_done,
    output logic o_m_axi_awvalid,
    input  logic i_m_axi_awready,
    output logic [AXI_ID_W-1:0] o_m_axi_awid,
    output addr_t o_m_axi_awaddr,
    output logic [7:0] o_m_axi_awlen,
    output logic [2:0] o_m_axi_awsize,
    output logic [1:0] o_m_axi_awburst,
    output logic [3:0] o_m_axi_awcache,
    output logic [2:0] o_m_axi_awprot,
    output logic o_m_axi_wvalid,
    input  logic i_m_axi_wready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic o_m_axi_wlast,
    input  logic i_m_axi_bvalid,
    output logic o_m_axi_bready,
    input  logic [AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [1:0] i_m_axi_bresp,
    output logic o_m_axi_arvalid,
    input  logic i_m_axi_arready,
    output logic [AXI_ID_W-1:0] o_m_axi_arid,
    output addr_t o_m_axi_araddr,
    output logic [7:0] o_m_axi_arlen,
    output logic [2:0] o_m_axi_arsize,
    output logic [1:0] o_m_axi_arburst,
    output logic [3:0] o_m_axi_arcache,
    output logic [2:0] o_m_axi_arprot,
    input  logic i_m_axi_rvalid,
    output logic o_m_axi_rready,
    input  logic [AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [1:0] i_m_axi_rresp,
    input  logic i_m_axi_rlast
);

  assign o_wr_req_ready = '0;
  assign o_wr_data_ready = '0;
  assign o_rd_req_ready = '0;
  assign o_rd_data_valid = '0;
  assign o_rd_data = '0;
  assign o_done_valid = '0;
  assign o_done = '0;
  assign o_m_axi_awvalid = '0;
  assign o_m_axi_awid = '0;
  assign o_m_axi_awaddr = '0;
  assign o_m_axi_awlen = '0;
  assign o_m_axi_awsize = '0;
  assign o_m_axi_awburst = '0;
  assign o_m_axi_awcache = '0;
  assign o_m_axi_awprot = '0;
  assign o_m_axi_wvalid = '0;
  assign o_m_axi_wdata = '0;
  assign o_m_axi_wstrb = '0;
  assign o_m_axi_wlast = '0;
  assign o_m_axi_bready = '0;
  assign o_m_axi_arvalid = '0;
  assign o_m_axi_arid = '0;
  assign o_m_axi_araddr = '0;
  assign o_m_axi_arlen = '0;
  assign o_m_axi_arsize = '0;
  assign o_m_axi_arburst = '0;
  assign o_m_axi_arcache = '0;
  assign o_m_axi_arprot = '0;
  assign o_m_axi_rready = '0;

endmodule
