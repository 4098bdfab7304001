module bnc_pass_monitor
  import bnc_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input cycle_t                               i_cycle,
    input frame_event_t                         i_event,
    input logic                                 i_job_valid,
    input logic                                 o_job_ready,
    input host_job_t                            i_job,
    input logic                                 i_abort_valid,
    input logic            [              15:0] i_abort_tag,
    input logic                                 i_sweep_done_valid,
    input sweep_done_t                          i_sweep_done,
    input job_alloc_t      [       NUM_JOBS-1:0] o_jobs,
    input logic                                 i_cw_ready_valid,
    input cw_ready_t                            i_cw_ready,
    input logic                                 o_decode_valid,
    input logic                                 i_decode_ready,
    input decode_cmd_t                          o_decode,
    input logic            [    NUM_ENGINES-1:0] i_result_valid,
    input logic            [    NUM_ENGINES-1:0] o_result_ready,
    input decode_result_t  [    NUM_ENGINES-1:0] i_result,
    input logic                                 i_publish_valid,
    input publish_t                             i_publish,
    input cw_soft_t        [         NUM_CW-1:0] o_cw_soft,
    input logic                                 o_pass_valid,
    input logic                                 i_pass_ready,
    input pass_cmd_t                            o_pass,
    input logic                                 i_pass_done_valid,
    input pass_cmd_t                            i_pass_done,
    input logic                                 o_abort_job_valid,
    input job_t                                 o_abort_job,
    input logic                                 o_compl_valid,
    input logic                                 i_compl_ready,
    input completion_t                          o_compl
);

  int          log_file;
  string       outdir;
  logic        pass_valid_r;
  job_alloc_t  [NUM_JOBS-1:0] jobs_r;
  logic        [NUM_JOBS-1:0] jobs_seen;
  cw_soft_t    [NUM_CW-1:0] cw_soft_r;
  logic        cw_soft_seen;

  initial begin
    log_file = 0;
    if ($value$plusargs("outdir=%s", outdir)) begin
      log_file = $fopen({outdir, "/pass_log.txt"}, "w");
      $fdisplay(log_file, "# kind cycle fields, written by bnc_pass_monitor");
    end
  end

  final begin
    if (log_file != 0) $fclose(log_file);
  end

  function automatic logic job_changed(job_alloc_t now, job_alloc_t previous);
    return now.valid != previous.valid || now.user != previous.user || now.frame_id != previous.frame_id ||
        now.cw_base != previous.cw_base || now.num_cw != previous.num_cw ||
        now.stopped != previous.stopped || now.release_due != previous.release_due;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
      jobs_seen    <= '0;
      cw_soft_seen <= 1'b0;
    end else begin
      cw_soft_r    <= o_cw_soft;
      cw_soft_seen <= 1'b1;
      pass_valid_r <= o_pass_valid && !i_pass_ready;
      jobs_r       <= o_jobs;
      for (int slot = 0; slot < NUM_JOBS; slot++) begin
        jobs_seen[slot] <= 1'b1;
      end
    end
  end

  // one line per event at the scheduler's ports
  always_ff @(posedge i_clk) begin
    if (i_rst_n && log_file != 0) begin
      // time stamps let the write log be placed on the cycle count
      if (i_cycle[11:0] == '0) $fdisplay(log_file, "T %0d %0t", i_cycle, $time);
      for (int slot = 0; slot < NUM_JOBS; slot++) begin
        if (!jobs_seen[slot] || job_changed(o_jobs[slot], jobs_r[slot])) begin
          $fdisplay(log_file, "J %0d %0d %0d %0d %0d %0d %0d %0d %0d", i_cycle, slot,
                    o_jobs[slot].valid, o_jobs[slot].user, o_jobs[slot].frame_id,
                    o_jobs[slot].cw_base, o_jobs[slot].num_cw, o_jobs[slot].stopped,
                    o_jobs[slot].release_due);
        end
      end
      if (i_cw_ready_valid) begin
        $fdisplay(log_file, "K %0d %0d %0d %0d %0d %0d %0d", i_cycle, i_cw_ready.cw, i_cw_ready.job,
                  i_cw_ready.extra, i_cw_ready.dropped, i_cw_ready.partial, i_cw_ready.rewritten);
      end
      if (o_decode_valid && i_decode_ready) begin
        $fdisplay(log_file, "D %0d %0d %0d %0d %0d %0d %0d", i_cycle, o_decode.cw, o_decode.job,
                  o_decode.user, o_decode.engine, o_decode.pass, o_decode.publish);
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (i_result_valid[engine] && o_result_ready[engine]) begin
          $fdisplay(log_file, "R %0d %0d %0d %0d %0d %0d %0d %0d", i_cycle, engine,
                    i_result[engine].cw, i_result[engine].job, i_result[engine].crc_ok,
                    i_result[engine].dropped, i_result[engine].harq_written,
                    i_result[engine].extrinsic_sent);
        end
      end
      // codeword state as the detector and the remapper see it, from the cycle it shows
      for (int cw = 0; cw < NUM_CW; cw++) begin
        if (cw_soft_seen && o_cw_soft[cw] != cw_soft_r[cw]) begin
          $fdisplay(log_file, "Q %0d %0d %0d %0d", i_cycle, cw, o_cw_soft[cw].state, o_cw_soft[cw].version);
        end
      end
      if (i_publish_valid) begin
        $fdisplay(log_file, "P %0d %0d %0d %0d %0d", i_cycle, i_publish.cw, i_publish.job,
                  i_publish.version, i_publish.flipped);
      end
      if (o_pass_valid && !pass_valid_r) begin
        $fdisplay(log_file, "V %0d %0d %0d %0d", i_cycle, o_pass.cw, o_pass.job, o_pass.pass);
      end
      if (o_pass_valid && i_pass_ready) begin
        $fdisplay(log_file, "G %0d %0d %0d %0d", i_cycle, o_pass.cw, o_pass.job, o_pass.pass);
      end
      if (i_job_valid && o_job_ready) begin
        $fdisplay(log_file, "I %0d %0d %0d %0d %0d", i_cycle, i_job.desc.tag, i_job.desc.user,
                  i_job.desc.frame_id, i_job.late || i_job.reason != INVALID_NONE);
      end
      if (i_abort_valid) begin
        $fdisplay(log_file, "A %0d %0d", i_cycle, i_abort_tag);
      end
      if (i_sweep_done_valid) begin
        $fdisplay(log_file, "S %0d %0d %0d %0d", i_cycle, i_sweep_done.frame_id, i_sweep_done.symbol,
                  i_sweep_done.slot);
      end
      if (i_pass_done_valid) begin
        $fdisplay(log_file, "O %0d %0d %0d %0d", i_cycle, i_pass_done.cw, i_pass_done.job, i_pass_done.pass);
      end
      if (o_abort_job_valid) begin
        $fdisplay(log_file, "X %0d %0d", i_cycle, o_abort_job);
      end
      if (o_compl_valid && i_compl_ready) begin
        $fdisplay(log_file, "C %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  i_cycle, o_compl.tag, o_compl.user, o_compl.status, o_compl.frame_id,
                  o_compl.num_cw, o_compl.crc_pass, o_compl.decode_fail, o_compl.passes,
                  o_compl.overflow_count, o_compl.drop_count, o_compl.window_count,
                  o_compl.read_error_count, o_compl.write_error_count, o_compl.invalid_reason,
                  o_compl.harq_valid, o_compl.data_valid, o_compl.input_error,
                  o_compl.first_pass_time, o_compl.done_time, o_compl.extra_passes,
                  o_compl.slot_drop_count);
      end
      if (i_event.valid) begin
        $fdisplay(log_file, "F %0d %0d %0d %0d", i_cycle, i_event.kind, i_event.cfg.frame_id,
                  i_event.symbol);
      end
      $fflush(log_file);
    end
  end

endmodule

bind bnc_scheduler bnc_pass_monitor u_pass_monitor (.*);
