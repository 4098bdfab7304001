module bnc_dma
  import bnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input user_cfg_t [NUM_USERS-1:0] i_users,
    input logic [DMA_WRITERS-1:0] i_wr_req_valid,
    output logic [DMA_WRITERS-1:0] o_wr_req_ready,
    input dma_req_t [DMA_WRITERS-1:0] i_wr_req,
    input logic [DMA_WRITERS-1:0] i_wr_data_valid,
    output logic [DMA_WRITERS-1:0] o_wr_data_ready,
    input dma_wdata_t [DMA_WRITERS-1:0] i_wr_data,
    input logic i_rd_req_valid,
    output logic o_rd_req_ready,
    input dma_req_t i_rd_req,
    output logic o_rd_data_valid,
    input logic i_rd_data_ready,
    output dma_rdata_t o_rd_data,
    output logic o_done_valid,
    output dma_done_t o_done,
    output logic o_m_axi_awvalid,
    input logic i_m_axi_awready,
    output logic [AXI_ID_W-1:0] o_m_axi_awid,
    output addr_t o_m_axi_awaddr,
    output logic [7:0] o_m_axi_awlen,
    output logic [2:0] o_m_axi_awsize,
    output logic [1:0] o_m_axi_awburst,
    output logic [3:0] o_m_axi_awcache,
    output logic [2:0] o_m_axi_awprot,
    output logic o_m_axi_wvalid,
    input logic i_m_axi_wready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic o_m_axi_wlast,
    input logic i_m_axi_bvalid,
    output logic o_m_axi_bready,
    input logic [AXI_ID_W-1:0] i_m_axi_bid,
    input logic [1:0] i_m_axi_bresp,
    output logic o_m_axi_arvalid,
    input logic i_m_axi_arready,
    output logic [AXI_ID_W-1:0] o_m_axi_arid,
    output addr_t o_m_axi_araddr,
    output logic [7:0] o_m_axi_arlen,
    output logic [2:0] o_m_axi_arsize,
    output logic [1:0] o_m_axi_arburst,
    output logic [3:0] o_m_axi_arcache,
    output logic [2:0] o_m_axi_arprot,
    input logic i_m_axi_rvalid,
    output logic o_m_axi_rready,
    input logic [AXI_ID_W-1:0] i_m_axi_rid,
    input logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input logic [1:0] i_m_axi_rresp,
    input logic i_m_axi_rlast
);

  logic rst_n;
  logic rst_n_nxt;
  logic awvalid;
  logic wvalid;
  logic bready;
  logic arvalid;
  logic rready;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  // The handshake registers take i_rst_n through a copy, which keeps their
  // load off the gates of the AXI4 outputs.
  bnc_reset_copy u_reset_copy (
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n_nxt)
  );

  localparam int HAZARD_DEPTH = 4;
  localparam int OUTSTANDING = 8;
  localparam int SOURCES = DMA_WRITERS + 1;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_BUFFERABLE = 4'b0011;

  logic [HAZARD_DEPTH-1:0] hazard_valid;
  addr_t [HAZARD_DEPTH-1:0] hazard_start;
  logic [HAZARD_DEPTH-1:0][ADDR_W:0] hazard_end;
  logic [SOURCES-1:0] done_request;
  logic [SOURCES-1:0] done_grant;
  logic [SOURCE_W-1:0] done_index;
  dma_done_t [SOURCES-1:0] done_source;
  logic done_valid_r;
  dma_done_t done_r;

  bnc_dma_write #(
      .CLIENTS      (DMA_WRITERS),
      .HAZARD_CLIENT(DMA_WRITER_HARQ),
      .HAZARD_DEPTH (HAZARD_DEPTH),
      .OUTSTANDING  (OUTSTANDING)
  ) u_write (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_bus_rst_n   (rst_n_nxt),
      .i_users       (i_users),
      .i_req_valid   (i_wr_req_valid),
      .o_req_ready   (o_wr_req_ready),
      .i_req         (i_wr_req),
      .i_data_valid  (i_wr_data_valid),
      .o_data_ready  (o_wr_data_ready),
      .i_data        (i_wr_data),
      .o_done_valid  (done_request[DMA_WRITERS-1:0]),
      .i_done_grant  (done_grant[DMA_WRITERS-1:0]),
      .o_done        (done_source[DMA_WRITERS-1:0]),
      .o_hazard_valid(hazard_valid),
      .o_hazard_start(hazard_start),
      .o_hazard_end  (hazard_end),
      .o_awvalid     (awvalid),
      .i_awready     (i_m_axi_awready),
      .o_awid        (o_m_axi_awid),
      .o_awaddr      (o_m_axi_awaddr),
      .o_awlen       (o_m_axi_awlen),
      .o_wvalid      (wvalid),
      .i_wready      (i_m_axi_wready),
      .o_wdata       (o_m_axi_wdata),
      .o_wlast       (o_m_axi_wlast),
      .i_bvalid      (i_m_axi_bvalid),
      .o_bready      (bready),
      .i_bid         (i_m_axi_bid),
      .i_bresp       (i_m_axi_bresp)
  );

  bnc_dma_read #(
      .HAZARD_DEPTH(HAZARD_DEPTH),
      .OUTSTANDING (OUTSTANDING)
  ) u_read (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_bus_rst_n   (rst_n_nxt),
      .i_users       (i_users),
      .i_req_valid   (i_rd_req_valid),
      .o_req_ready   (o_rd_req_ready),
      .i_req         (i_rd_req),
      .o_data_valid  (o_rd_data_valid),
      .i_data_ready  (i_rd_data_ready),
      .o_data        (o_rd_data),
      .o_done_valid  (done_request[DMA_WRITERS]),
      .i_done_grant  (done_grant[DMA_WRITERS]),
      .o_done        (done_source[DMA_WRITERS]),
      .i_hazard_valid(hazard_valid),
      .i_hazard_start(hazard_start),
      .i_hazard_end  (hazard_end),
      .o_arvalid     (arvalid),
      .i_arready     (i_m_axi_arready),
      .o_arid        (o_m_axi_arid),
      .o_araddr      (o_m_axi_araddr),
      .o_arlen       (o_m_axi_arlen),
      .i_rvalid      (i_m_axi_rvalid),
      .o_rready      (rready),
      .i_rid         (i_m_axi_rid),
      .i_rdata       (i_m_axi_rdata),
      .i_rresp       (i_m_axi_rresp),
      .i_rlast       (i_m_axi_rlast)
  );

  // completions, one per cycle
  bnc_rr_arbiter #(
      .N(SOURCES)
  ) u_done_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_request    (done_request),
      .i_advance    (1'b1),
      .o_grant      (done_grant),
      .o_grant_index(done_index)
  );

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      done_valid_r <= 1'b0;
      done_r <= '0;
    end else begin
      done_valid_r <= done_request != '0;
      if (done_request != '0) begin
        done_r <= done_source[done_index];
      end
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done = done_r;

  // The memory side's handshakes also follow the block's reset input directly,
  // so that they are low from the first cycle of a reset, as AXI4 requires.
  // Each is one gate of a register and i_rst_n.
  assign o_m_axi_awvalid = awvalid && i_rst_n;
  assign o_m_axi_wvalid = wvalid && i_rst_n;
  assign o_m_axi_bready = bready && i_rst_n;
  assign o_m_axi_arvalid = arvalid && i_rst_n;
  assign o_m_axi_rready = rready && i_rst_n;

  // fixed burst attributes
  assign o_m_axi_awsize = BEAT_SIZE;
  assign o_m_axi_awburst = BURST_INCR;
  assign o_m_axi_awcache = CACHE_BUFFERABLE;
  assign o_m_axi_awprot = '0;
  assign o_m_axi_wstrb = '1;
  assign o_m_axi_arsize = BEAT_SIZE;
  assign o_m_axi_arburst = BURST_INCR;
  assign o_m_axi_arcache = CACHE_BUFFERABLE;
  assign o_m_axi_arprot = '0;

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
      {o_m_axi_wdata, o_m_axi_wlast}
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(done_grant));

endmodule
