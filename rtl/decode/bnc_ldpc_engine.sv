module bnc_ldpc_engine
  import bnc_pkg::*;
  import bnc_decode_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  code_write_t i_code_write,
    input  logic [CRC_W-1:0] i_crc_poly,
    input  logic i_load_valid,
    output logic o_load_ready,
    input  load_beat_t i_load,
    output logic o_result_valid,
    input  logic i_result_ready,
    output decode_result_t o_result,
    output logic o_done_valid,
    output engine_done_t o_done,
    output logic o_wr_req_valid,
    input  logic i_wr_req_ready,
    output dma_req_t o_wr_req,
    output logic o_wr_data_valid,
    input  logic i_wr_data_ready,
    output dma_wdata_t o_wr_data,
    output logic o_extrinsic_valid,
    input  logic i_extrinsic_ready,
    output extrinsic_beat_t o_extrinsic,
    output logic o_writeback_valid,
    input  logic i_writeback_ready,
    output writeback_beat_t o_writeback,
    input  logic i_abort_valid,
    input  job_t i_abort_job
);

  assign o_load_ready = '0;
  assign o_result_valid = '0;
  assign o_result = '0;
  assign o_done_valid = '0;
  assign o_done = '0;
  assign o_wr_req_valid = '0;
  assign o_wr_req = '0;
  assign o_wr_data_valid = '0;
  assign o_wr_data = '0;
  assign o_extrinsic_valid = '0;
  assign o_extrinsic = '0;
  assign o_writeback_valid = '0;
  assign o_writeback = '0;

endmodule
