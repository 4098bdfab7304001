module bnc_host
  import bnc_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_s_axil_awvalid,
    output logic o_s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [2:0] i_s_axil_awprot,
    input  logic i_s_axil_wvalid,
    output logic o_s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [3:0] i_s_axil_wstrb,
    output logic o_s_axil_bvalid,
    input  logic i_s_axil_bready,
    output logic [1:0] o_s_axil_bresp,
    input  logic i_s_axil_arvalid,
    output logic o_s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [2:0] i_s_axil_arprot,
    output logic o_s_axil_rvalid,
    input  logic i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [1:0] o_s_axil_rresp,
    output logic o_irq_completion,
    output logic o_irq_error,
    output logic o_irq_frame,
    output logic o_enable,
    output logic o_armed_valid,
    output frame_cfg_t o_armed_cfg,
    input  logic i_armed_take,
    input  frame_event_t i_event,
    input  chan_frame_t i_chan_frame,
    output user_cfg_t [NUM_USERS-1:0] o_users,
    output code_write_t o_code_write,
    output logic [CRC_W-1:0] o_crc_poly,
    output logic [15:0] o_noise_floor,
    output cycle_t o_watchdog_limit,
    output cycle_t o_latency_budget,
    output cycle_t o_cycle,
    input  job_alloc_t [NUM_JOBS-1:0] i_jobs,
    output logic o_job_valid,
    input  logic i_job_ready,
    output host_job_t o_job,
    output logic o_abort_valid,
    output logic [15:0] o_abort_tag,
    input  logic i_abort_miss,
    input  logic i_compl_valid,
    output logic o_compl_ready,
    input  completion_t i_compl
);

  assign o_s_axil_awready = '0;
  assign o_s_axil_wready = '0;
  assign o_s_axil_bvalid = '0;
  assign o_s_axil_bresp = '0;
  assign o_s_axil_arready = '0;
  assign o_s_axil_rvalid = '0;
  assign o_s_axil_rdata = '0;
  assign o_s_axil_rresp = '0;
  assign o_irq_completion = '0;
  assign o_irq_error = '0;
  assign o_irq_frame = '0;
  assign o_enable = '0;
  assign o_armed_valid = '0;
  assign o_armed_cfg = '0;
  assign o_users = '0;
  assign o_code_write = '0;
  assign o_crc_poly = '0;
  assign o_noise_floor = '0;
  assign o_watchdog_limit = '0;
  assign o_latency_budget = '0;
  assign o_cycle = '0;
  assign o_job_valid = '0;
  assign o_job = '0;
  assign o_abort_valid = '0;
  assign o_abort_tag = '0;
  assign o_compl_ready = '0;

endmodule
