module bnc_scheduler
  import bnc_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  cycle_t i_cycle,
    input  cycle_t i_watchdog_limit,
    input  cycle_t i_latency_budget,
    input  user_cfg_t [NUM_USERS-1:0] i_users,
    input  logic i_job_valid,
    output logic o_job_ready,
    input  host_job_t i_job,
    input  logic i_abort_valid,
    input  logic [15:0] i_abort_tag,
    output logic o_abort_miss,
    input  frame_event_t i_event,
    input  chan_frame_t i_chan_frame,
    input  weight_progress_t i_weight_progress,
    output logic o_weight_release,
    input  logic i_sweep_done_valid,
    input  sweep_done_t i_sweep_done,
    output job_alloc_t [NUM_JOBS-1:0] o_jobs,
    input  logic i_cw_ready_valid,
    input  cw_ready_t i_cw_ready,
    output logic o_decode_valid,
    input  logic i_decode_ready,
    output decode_cmd_t o_decode,
    input  logic [NUM_ENGINES-1:0] i_result_valid,
    output logic [NUM_ENGINES-1:0] o_result_ready,
    input  decode_result_t [NUM_ENGINES-1:0] i_result,
    input  logic i_dma_done_valid,
    input  dma_done_t i_dma_done,
    input  logic i_publish_valid,
    input  publish_t i_publish,
    output cw_soft_t [NUM_CW-1:0] o_cw_soft,
    output logic o_pass_valid,
    input  logic i_pass_ready,
    output pass_cmd_t o_pass,
    output logic o_abort_job_valid,
    output job_t o_abort_job,
    output logic o_compl_valid,
    input  logic i_compl_ready,
    output completion_t o_compl
);

  assign o_job_ready = '0;
  assign o_abort_miss = '0;
  assign o_weight_release = '0;
  assign o_jobs = '0;
  assign o_decode_valid = '0;
  assign o_decode = '0;
  assign o_result_ready = '0;
  assign o_cw_soft = '0;
  assign o_pass_valid = '0;
  assign o_pass = '0;
  assign o_abort_job_valid = '0;
  assign o_abort_job = '0;
  assign o_compl_valid = '0;
  assign o_compl = '0;

endmodule
