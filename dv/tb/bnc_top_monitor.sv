module bnc_top_monitor
  import bnc_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input frame_event_t                          frame_event,
    input chan_frame_t                           chan_frame,
    input weight_progress_t                      weight_progress,
    input logic                                  job_valid,
    input logic                                  job_ready,
    input host_job_t                             host_job,
    input logic                                  sweep_done_valid,
    input sweep_done_t                           sweep_done,
    input logic                                  det_valid,
    input logic                                  det_ready,
    input logic                                  llr_valid,
    input logic                                  llr_ready,
    input logic                                  cw_ready_valid,
    input cw_ready_t                             cw_ready,
    input logic                                  decode_valid,
    input logic                                  decode_ready,
    input decode_cmd_t                           decode_cmd,
    input logic [NUM_ENGINES-1:0]                result_valid,
    input logic [NUM_ENGINES-1:0]                result_ready,
    input decode_result_t [NUM_ENGINES-1:0]      result,
    input logic [NUM_ENGINES-1:0]                writeback_valid,
    input logic [NUM_ENGINES-1:0]                writeback_ready,
    input logic [DMA_WRITERS-1:0]                dma_wr_req_valid,
    input logic [DMA_WRITERS-1:0]                dma_wr_req_ready,
    input dma_req_t [DMA_WRITERS-1:0]            dma_wr_req,
    input logic                                  dma_rd_req_valid,
    input logic                                  dma_rd_req_ready,
    input logic                                  dma_done_valid,
    input dma_done_t                             dma_done,
    input logic                                  compl_valid,
    input logic                                  compl_ready,
    input completion_t                           compl
);

  bit verbose;
  longint cycle;
  int det_beats;
  int llr_beats;
  logic weight_complete_r;
  logic [NUM_ENGINES-1:0] writeback_valid_r;
  logic [NUM_ENGINES-1:0] result_valid_r;

  initial verbose = $test$plusargs("monitor");

  always_ff @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n && verbose) begin
      if (frame_event.valid) begin
        $display("[%0d] event %s frame %0d symbol %0d slot %0d overflow %0d", cycle,
                 frame_event.kind.name(), frame_event.cfg.frame_id, frame_event.symbol,
                 frame_event.slot, frame_event.overflow_count);
      end
      if (chan_frame.valid) begin
        $display("[%0d] channel frame %0d base %0d noise %0d lost %0d", cycle,
                 chan_frame.cfg.frame_id, chan_frame.base, chan_frame.noise_var, chan_frame.lost);
      end
      if (weight_progress.valid && weight_progress.complete && !weight_complete_r) begin
        $display("[%0d] weights complete frame %0d base %0d written %0d", cycle,
                 weight_progress.frame_id, weight_progress.base, weight_progress.written);
      end
      if (job_valid && job_ready) begin
        $display("[%0d] job tag %h user %0d frame %0d late %0d reason %0d", cycle,
                 host_job.desc.tag, host_job.desc.user, host_job.desc.frame_id, host_job.late,
                 host_job.reason);
      end
      if (sweep_done_valid) begin
        $display("[%0d] sweep done frame %0d symbol %0d (%0d detector beats, %0d llr beats)",
                 cycle, sweep_done.frame_id, sweep_done.symbol, det_beats, llr_beats);
      end
      if (cw_ready_valid) begin
        $display("[%0d] codeword %0d job %0d ready dropped %0d", cycle, cw_ready.cw,
                 cw_ready.job, cw_ready.dropped);
      end
      if (decode_valid && decode_ready) begin
        $display("[%0d] decode codeword %0d job %0d engine %0d", cycle, decode_cmd.cw,
                 decode_cmd.job, decode_cmd.engine);
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (result_valid[engine] && result_ready[engine]) begin
          $display("[%0d] result engine %0d codeword %0d crc %0d iterations %0d dropped %0d",
                   cycle, engine, result[engine].cw, result[engine].crc_ok,
                   result[engine].iterations, result[engine].dropped);
        end
      end
      for (int writer = 0; writer < DMA_WRITERS; writer++) begin
        if (dma_wr_req_valid[writer] && dma_wr_req_ready[writer]) begin
          $display("[%0d] dma write client %0d address %h beats %0d job %0d", cycle, writer,
                   dma_wr_req[writer].addr, dma_wr_req[writer].beats, dma_wr_req[writer].job);
        end
      end
      if (dma_rd_req_valid && dma_rd_req_ready) begin
        $display("[%0d] dma read", cycle);
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (writeback_valid[engine] && !writeback_valid_r[engine]) begin
          $display("[%0d] write-back starts engine %0d ready %0d", cycle, engine,
                   writeback_ready[engine]);
        end
        if (result_valid[engine] && !result_valid_r[engine]) begin
          $display("[%0d] result offered engine %0d ready %0d", cycle, engine,
                   result_ready[engine]);
        end
      end
      if (dma_done_valid) begin
        $display("[%0d] dma done job %0d client %0d read %0d error %0d window %0d", cycle,
                 dma_done.job, dma_done.client, dma_done.is_read, dma_done.error,
                 dma_done.window);
      end
      if (compl_valid && compl_ready) begin
        $display("[%0d] completion tag %h status %0d crc_pass %0d", cycle, compl.tag,
                 compl.status, compl.crc_pass);
      end
    end
  end

  // Periodic view of the decoder drain, for hangs. It only prints, and a
  // netlist of the engine has no drain registers of these names, so a netlist
  // run of the engine leaves it out.
`ifndef BNC_NETLIST_LDPC
  always_ff @(posedge i_clk) begin
    if (verbose && cycle % 50000 == 0 && cycle > 0) begin
      $display("[%0d] drain states %0d %0d crc pending %0d dma pending %0d", cycle,
               bnc_top.g_engine[0].u_ldpc_engine.u_drain.state_r,
               bnc_top.g_engine[1].u_ldpc_engine.u_drain.state_r,
               bnc_top.g_engine[0].u_ldpc_engine.u_drain.crc_pending_r,
               bnc_top.g_engine[0].u_ldpc_engine.u_drain.dma_pending_r);
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    weight_complete_r <= weight_progress.valid && weight_progress.complete;
    writeback_valid_r <= writeback_valid;
    result_valid_r <= result_valid;
    if (det_valid && det_ready) det_beats <= det_beats + 1;
    if (llr_valid && llr_ready) llr_beats <= llr_beats + 1;
  end

endmodule
