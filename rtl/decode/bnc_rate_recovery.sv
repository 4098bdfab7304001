module bnc_rate_recovery
  import bnc_pkg::*;
  import bnc_decode_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  user_cfg_t [NUM_USERS-1:0] i_users,
    input  code_write_t i_code_write,
    input  logic i_llr_valid,
    output logic o_llr_ready,
    input  llr_beat_t i_llr,
    output logic o_cw_ready_valid,
    output cw_ready_t o_cw_ready,
    input  logic i_decode_valid,
    output logic o_decode_ready,
    input  decode_cmd_t i_decode,
    output logic [NUM_ENGINES-1:0] o_load_valid,
    input  logic [NUM_ENGINES-1:0] i_load_ready,
    output load_beat_t [NUM_ENGINES-1:0] o_load,
    input  logic [NUM_ENGINES-1:0] i_engine_done_valid,
    input  engine_done_t [NUM_ENGINES-1:0] i_engine_done,
    input  logic [NUM_ENGINES-1:0] i_writeback_valid,
    output logic [NUM_ENGINES-1:0] o_writeback_ready,
    input  writeback_beat_t [NUM_ENGINES-1:0] i_writeback,
    output logic o_harq_rd_req_valid,
    input  logic i_harq_rd_req_ready,
    output dma_req_t o_harq_rd_req,
    input  logic i_harq_rd_data_valid,
    output logic o_harq_rd_data_ready,
    input  dma_rdata_t i_harq_rd_data,
    output logic o_harq_wr_req_valid,
    input  logic i_harq_wr_req_ready,
    output dma_req_t o_harq_wr_req,
    output logic o_harq_wr_data_valid,
    input  logic i_harq_wr_data_ready,
    output dma_wdata_t o_harq_wr_data,
    input  logic i_abort_valid,
    input  job_t i_abort_job
);

  assign o_llr_ready = '0;
  assign o_cw_ready_valid = '0;
  assign o_cw_ready = '0;
  assign o_decode_ready = '0;
  assign o_load_valid = '0;
  assign o_load = '0;
  assign o_writeback_ready = '0;
  assign o_harq_rd_req_valid = '0;
  assign o_harq_rd_req = '0;
  assign o_harq_rd_data_ready = '0;
  assign o_harq_wr_req_valid = '0;
  assign o_harq_wr_req = '0;
  assign o_harq_wr_data_valid = '0;
  assign o_harq_wr_data = '0;

endmodule
