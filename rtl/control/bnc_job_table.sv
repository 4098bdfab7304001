module bnc_job_table
  import bnc_pkg::*;
  import bnc_control_pkg::*;
#(
    parameter  int RECORDS       = 16,
    parameter  int OUTSTANDING_W = 11,
    localparam int RECORD_W      = $clog2(RECORDS),
    localparam int COUNT_W       = NUM_CW_JOB_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input cycle_t i_cycle,
    input cycle_t i_watchdog_limit,
    input logic i_admit,
    input job_t i_admit_slot,
    input host_job_t i_job,
    input cw_t i_admit_base,
    input logic [RECORD_W-1:0] i_admit_record,
    input logic [NUM_JOBS-1:0] i_abort_hit,
    input logic i_frame_start,
    input logic [RECORD_W-1:0] i_frame_start_record,
    input logic [RECORDS-1:0] i_orphan,
    input logic [RECORDS-1:0] i_frame_end,
    input logic i_deadline_valid,
    input logic [RECORD_W-1:0] i_deadline_record,
    input cycle_t i_deadline,
    input logic i_retire,
    input logic [RECORD_W-1:0] i_retire_record,
    input logic [NUM_JOBS-1:0][COUNT_W-1:0] i_issued,
    input logic [NUM_JOBS-1:0][COUNT_W-1:0] i_results,
    input logic [NUM_JOBS-1:0][COUNT_W-1:0] i_final,
    input logic signed [NUM_JOBS-1:0][OUTSTANDING_W-1:0] i_outstanding,
    input logic [NUM_JOBS-1:0] i_detect_open,
    input logic [NUM_JOBS-1:0] i_closed,
    input logic [NUM_JOBS-1:0] i_publish_open,
    input logic [NUM_JOBS-1:0] i_pushed,
    input logic [NUM_JOBS-1:0] i_release_due,
    output logic [NUM_JOBS-1:0] o_valid,
    output phase_e [NUM_JOBS-1:0] o_phase,
    output end_kind_e [NUM_JOBS-1:0] o_end_kind,
    output logic [NUM_JOBS-1:0] o_stopping,
    output logic [NUM_JOBS-1:0][RECORD_W-1:0] o_record,
    output logic [NUM_JOBS-1:0][15:0] o_tag,
    output user_t [NUM_JOBS-1:0] o_user,
    output frame_id_t [NUM_JOBS-1:0] o_frame,
    output modulation_e [NUM_JOBS-1:0] o_modulation,
    output cw_t [NUM_JOBS-1:0] o_cw_base,
    output logic [NUM_JOBS-1:0][COUNT_W-1:0] o_num_cw,
    output logic [NUM_JOBS-1:0][COLUMN_W-1:0] o_columns,
    output logic [NUM_JOBS-1:0][CODE_W-1:0] o_code,
    output cycle_t [NUM_JOBS-1:0] o_time,
    output cycle_t [NUM_JOBS-1:0] o_deadline,
    output logic [NUM_JOBS-1:0] o_deadline_valid,
    output logic o_abort_job_valid,
    output job_t o_abort_job,
    output job_alloc_t [NUM_JOBS-1:0] o_jobs
);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RECORD_W-1:0] record_t;

  // job table
  logic [NUM_JOBS-1:0] valid_r;
  phase_e [NUM_JOBS-1:0] phase_r;
  record_t [NUM_JOBS-1:0] record_r;
  logic [NUM_JOBS-1:0][15:0] tag_r;
  user_t [NUM_JOBS-1:0] user_r;
  frame_id_t [NUM_JOBS-1:0] frame_r;
  modulation_e [NUM_JOBS-1:0] modulation_r;
  logic [NUM_JOBS-1:0][NUM_LAYERS-1:0] layer_mask_r;
  logic [NUM_JOBS-1:0][1:0] last_range_r;
  sc_range_t [NUM_JOBS-1:0][NUM_RANGES-1:0] ranges_r;
  cw_t [NUM_JOBS-1:0] cw_base_r;
  count_t [NUM_JOBS-1:0] num_cw_r;
  logic [NUM_JOBS-1:0][COLUMN_W-1:0] columns_r;
  logic [NUM_JOBS-1:0][CODE_W-1:0] code_r;
  logic [NUM_JOBS-1:0][1:0] rv_r;
  cycle_t [NUM_JOBS-1:0] time_r;
  cycle_t [NUM_JOBS-1:0] deadline_r;
  logic [NUM_JOBS-1:0] deadline_valid_r;
  end_kind_e [NUM_JOBS-1:0] end_kind_r;
  logic [NUM_JOBS-1:0] stopped_r;

  // outcome
  logic [NUM_JOBS-1:0] watchdog_hit;
  logic [NUM_JOBS-1:0] finished;
  logic [NUM_JOBS-1:0] decided;

  // watchdog scan
  job_t watch_index_r;
  logic watch_check_r;
  job_t watch_job_r;
  cycle_t watch_time_r;
  logic watch_compare_r;
  job_t watch_compare_job_r;
  cycle_t watch_compare_time_r;
  cycle_t watch_elapsed_r;

  // notifications
  logic [NUM_JOBS-1:0] notify_r;
  logic [NUM_JOBS-1:0] notify_set;
  logic [NUM_JOBS-1:0] notify_grant;
  logic abort_job_valid_r;
  job_t abort_job_r;

  // watchdog, one job per cycle over three stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_index_r   <= '0;
      watch_check_r   <= 1'b0;
      watch_compare_r <= 1'b0;
    end else begin
      watch_index_r <= watch_index_r + 1'b1;
      watch_check_r <= valid_r[watch_index_r] && i_watchdog_limit != '0 &&
          (phase_r[watch_index_r] == PHASE_WAIT || phase_r[watch_index_r] == PHASE_RUN);
      watch_compare_r <= watch_check_r;
    end
  end

  always_ff @(posedge i_clk) begin
    watch_job_r <= watch_index_r;
    watch_time_r <= time_r[watch_index_r];
    watch_compare_job_r <= watch_job_r;
    watch_compare_time_r <= watch_time_r;
    watch_elapsed_r <= i_cycle - watch_time_r;
  end

  always_comb begin
    watchdog_hit = '0;
    if (watch_compare_r && watch_elapsed_r >= i_watchdog_limit && i_watchdog_limit != '0 &&
        time_r[watch_compare_job_r] == watch_compare_time_r) begin
      watchdog_hit[watch_compare_job_r] = 1'b1;
    end
  end

  // job table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      phase_r <= '{default: PHASE_WAIT};
      deadline_valid_r <= '0;
      end_kind_r <= '{default: END_NONE};
      stopped_r <= '0;
      notify_r <= '0;
    end else begin
      notify_r <= (notify_r & ~notify_grant) | notify_set;
      for (int job = 0; job < NUM_JOBS; job++) begin
        // outcome, with abort ahead of watchdog ahead of input errors
        case (phase_r[job])
          PHASE_WAIT, PHASE_RUN: begin
            if (i_abort_hit[job]) begin
              phase_r[job] <= PHASE_DRAIN;
              end_kind_r[job] <= END_ABORT;
            end else if (watchdog_hit[job]) begin
              phase_r[job] <= PHASE_DRAIN;
              end_kind_r[job] <= END_WATCHDOG;
            end else if (i_frame_end[record_r[job]]) begin
              phase_r[job] <= PHASE_DRAIN;
              end_kind_r[job] <= END_INPUT;
            end else if (phase_r[job] == PHASE_WAIT && i_orphan[record_r[job]]) begin
              phase_r[job] <= PHASE_DONE;
              end_kind_r[job] <= END_INPUT;
            end else if (phase_r[job] == PHASE_WAIT && i_frame_start &&
                         i_frame_start_record == record_r[job]) begin
              phase_r[job] <= PHASE_RUN;
            end else if (phase_r[job] == PHASE_RUN && finished[job]) begin
              phase_r[job] <= PHASE_DONE;
            end
          end
          PHASE_DRAIN: begin
            if (i_issued[job] == i_results[job] && i_outstanding[job] == '0 &&
                !i_detect_open[job] && i_closed[job] && !i_publish_open[job]) begin
              phase_r[job] <= PHASE_DONE;
            end
          end
          PHASE_DONE: begin
            if (i_pushed[job]) begin
              phase_r[job]   <= PHASE_STOPPED;
              stopped_r[job] <= 1'b1;
            end
          end
          default: ;
        endcase

        if (i_retire && valid_r[job] && record_r[job] == i_retire_record) begin
          valid_r[job] <= 1'b0;
        end

        if (i_deadline_valid && valid_r[job] && record_r[job] == i_deadline_record) begin
          deadline_valid_r[job] <= 1'b1;
        end

        if (i_admit && i_admit_slot == job_t'(job)) begin
          valid_r[job] <= 1'b1;
          phase_r[job] <= PHASE_WAIT;
          end_kind_r[job] <= END_NONE;
          stopped_r[job] <= 1'b0;
          deadline_valid_r[job] <= 1'b0;
        end
      end
    end
  end

  // outcome time, admission time until the outcome is decided
  always_comb begin
    notify_set = '0;
    decided = '0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      finished[job] = i_final[job] == num_cw_r[job] && i_issued[job] == i_results[job] &&
          i_outstanding[job] == '0 && !i_detect_open[job] && !i_publish_open[job];
      if (valid_r[job] && (phase_r[job] == PHASE_WAIT || phase_r[job] == PHASE_RUN)) begin
        notify_set[job] = i_abort_hit[job] || watchdog_hit[job] || i_frame_end[record_r[job]];
        decided[job] = notify_set[job] || (phase_r[job] == PHASE_WAIT && i_orphan[record_r[job]]) ||
            (phase_r[job] == PHASE_RUN && finished[job]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (i_admit && i_admit_slot == job_t'(job)) begin
        time_r[job] <= i_cycle;
      end else if (decided[job]) begin
        time_r[job] <= i_cycle;
      end
      if (i_deadline_valid && record_r[job] == i_deadline_record) begin
        deadline_r[job] <= i_deadline;
      end
    end
  end

  // descriptor fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
      user_r <= '0;
      frame_r <= '0;
      modulation_r <= '{default: MOD_QPSK};
      layer_mask_r <= '0;
      last_range_r <= '0;
      ranges_r <= '0;
      cw_base_r <= '0;
      num_cw_r <= '0;
      columns_r <= '0;
      code_r <= '0;
      rv_r <= '0;
      record_r <= '0;
    end else if (i_admit) begin
      tag_r[i_admit_slot] <= i_job.desc.tag;
      user_r[i_admit_slot] <= i_job.desc.user;
      frame_r[i_admit_slot] <= i_job.desc.frame_id;
      modulation_r[i_admit_slot] <= i_job.desc.modulation;
      layer_mask_r[i_admit_slot] <= i_job.desc.layer_mask;
      last_range_r[i_admit_slot] <= i_job.desc.last_range;
      ranges_r[i_admit_slot] <= i_job.desc.ranges;
      cw_base_r[i_admit_slot] <= i_admit_base;
      num_cw_r[i_admit_slot] <= i_job.desc.num_cw;
      columns_r[i_admit_slot] <= symbol_columns(i_job.desc.e_len, i_job.desc.modulation);
      code_r[i_admit_slot] <= i_job.desc.code;
      rv_r[i_admit_slot] <= i_job.desc.rv;
      record_r[i_admit_slot] <= i_admit_record;
    end
  end

  // notifications to rate recovery and the decoders, one per cycle
  always_comb begin
    notify_grant = notify_r & (~notify_r + 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_job_valid_r <= 1'b0;
      abort_job_r <= '0;
    end else begin
      abort_job_valid_r <= notify_r != '0;
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (notify_grant[job]) begin
          abort_job_r <= job_t'(job);
        end
      end
    end
  end

  // job table as seen by the sweep
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      o_jobs[job].valid = valid_r[job];
      o_jobs[job].frame_id = frame_r[job];
      o_jobs[job].user = user_r[job];
      o_jobs[job].modulation = modulation_r[job];
      o_jobs[job].layer_mask = layer_mask_r[job];
      o_jobs[job].last_range = last_range_r[job];
      o_jobs[job].ranges = ranges_r[job];
      o_jobs[job].cw_base = cw_base_r[job];
      o_jobs[job].num_cw = num_cw_r[job];
      o_jobs[job].columns = columns_r[job];
      o_jobs[job].code = code_r[job];
      o_jobs[job].rv = rv_r[job];
      o_jobs[job].release_due = i_release_due[job];
      o_jobs[job].stopped = stopped_r[job];
    end
  end

  assign o_valid = valid_r;
  assign o_phase = phase_r;
  assign o_end_kind = end_kind_r;
  assign o_record = record_r;
  assign o_tag = tag_r;
  assign o_user = user_r;
  assign o_frame = frame_r;
  assign o_modulation = modulation_r;
  assign o_cw_base = cw_base_r;
  assign o_num_cw = num_cw_r;
  assign o_columns = columns_r;
  assign o_code = code_r;
  assign o_time = time_r;
  assign o_deadline = deadline_r;
  assign o_deadline_valid = deadline_valid_r;
  // outcome decided by abort, watchdog or input error, from the deciding cycle on
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      o_stopping[job] = notify_set[job] || end_kind_r[job] != END_NONE;
    end
  end

  assign o_abort_job_valid = abort_job_valid_r;
  assign o_abort_job = abort_job_r;

  logic unused_inputs;

  assign unused_inputs = ^{i_job.out_beats, i_job.harq_beats, i_job.late, i_job.refused, i_job.reason};

  // assertions
  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_job_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stopped_r[job] == (phase_r[job] == PHASE_STOPPED));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire && valid_r[job] && record_r[job] == i_retire_record |->
        phase_r[job] == PHASE_STOPPED);

    // a job that left the job table never completes again
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        phase_r[job] == PHASE_STOPPED |=> phase_r[job] == PHASE_STOPPED || !valid_r[job] ||
        $past(
        i_admit && i_admit_slot == job_t'(job)
    ));
  end

`ifndef SYNTHESIS
  // progress, proved at the ports by formal/bnc_scheduler_fv.sv
  localparam int WATCHDOG_SLACK = 40;

  cycle_t limit_r;
  cycle_t limit_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= i_watchdog_limit;
      limit_cycle_r <= i_cycle;
    end else begin
      limit_r <= i_watchdog_limit;
      if (i_watchdog_limit != limit_r) begin
        limit_cycle_r <= i_cycle;
      end
    end
  end

  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_progress_checks
    cycle_t elapsed;

    // The watchdog limit can change under a live job, so the bound also
    // restarts at the last change.
    assign elapsed = (i_cycle - time_r[job]) < (i_cycle - limit_cycle_r) ?
        i_cycle - time_r[job] : i_cycle - limit_cycle_r;

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[job] && (phase_r[job] == PHASE_WAIT || phase_r[job] == PHASE_RUN) &&
        i_watchdog_limit != '0 && i_watchdog_limit == limit_r |->
        elapsed <= i_watchdog_limit + cycle_t'(WATCHDOG_SLACK));
  end
`endif

endmodule
