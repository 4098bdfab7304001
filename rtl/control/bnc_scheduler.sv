module bnc_scheduler
  import bnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cycle_t i_cycle,
    input cycle_t i_watchdog_limit,
    input cycle_t i_latency_budget,
    input user_cfg_t [NUM_USERS-1:0] i_users,
    input logic i_job_valid,
    output logic o_job_ready,
    input host_job_t i_job,
    input logic i_abort_valid,
    input logic [15:0] i_abort_tag,
    output logic o_abort_miss,
    input frame_event_t i_event,
    input chan_frame_t i_chan_frame,
    input weight_progress_t i_weight_progress,
    output logic o_weight_release,
    input logic i_sweep_done_valid,
    input sweep_done_t i_sweep_done,
    output job_alloc_t [NUM_JOBS-1:0] o_jobs,
    input logic i_cw_ready_valid,
    input cw_ready_t i_cw_ready,
    output logic o_decode_valid,
    input logic i_decode_ready,
    output decode_cmd_t o_decode,
    input logic [NUM_ENGINES-1:0] i_result_valid,
    output logic [NUM_ENGINES-1:0] o_result_ready,
    input decode_result_t [NUM_ENGINES-1:0] i_result,
    input logic i_dma_done_valid,
    input dma_done_t i_dma_done,
    input logic i_publish_valid,
    input publish_t i_publish,
    output cw_soft_t [NUM_CW-1:0] o_cw_soft,
    output logic o_pass_valid,
    input logic i_pass_ready,
    output pass_cmd_t o_pass,
    input logic i_pass_done_valid,
    input pass_cmd_t i_pass_done,
    output logic o_abort_job_valid,
    output job_t o_abort_job,
    output logic o_compl_valid,
    input logic i_compl_ready,
    output completion_t o_compl
);

  import bnc_control_pkg::*;

  localparam int RECORDS = 16;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int COUNT_W = NUM_CW_JOB_W;
  localparam int OUTSTANDING_W = 11;

  typedef enum logic [2:0] {
    PHASE_WAIT,
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_DONE,
    PHASE_STOPPED
  } phase_e;

  typedef enum logic [1:0] {
    END_NONE,
    END_ABORT,
    END_WATCHDOG,
    END_INPUT
  } end_kind_e;


  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RECORD_W-1:0] record_t;

  function automatic logic [COLUMN_W-1:0] symbol_columns(logic [E_W-1:0] e_len,
                                                         modulation_e modulation);
    logic [31:0] third;
    case (modulation)
      MOD_QPSK:  return COLUMN_W'(e_len >> 1);
      MOD_QAM16: return COLUMN_W'(e_len >> 2);
      // E / 6 as (E / 2) x ceil(2^17 / 3) / 2^17, exact below 2^17
      MOD_QAM64: begin
        third = 32'(e_len >> 1) * 32'd43691;
        return COLUMN_W'(third >> 17);
      end
      default:   return COLUMN_W'(e_len >> 3);
    endcase
  endfunction

  function automatic logic [7:0] saturate8(logic [7:0] value, logic increment);
    return (increment && value != '1) ? value + 1'b1 : value;
  endfunction

  function automatic logic [15:0] saturate16(logic [15:0] value, logic increment);
    return (increment && value != '1) ? value + 1'b1 : value;
  endfunction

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
  count_t [NUM_JOBS-1:0] ready_r;
  count_t [NUM_JOBS-1:0] next_r;
  count_t [NUM_JOBS-1:0] issued_r;
  count_t [NUM_JOBS-1:0] results_r;
  count_t [NUM_JOBS-1:0] final_r;
  count_t [NUM_JOBS-1:0] crc_r;
  logic [NUM_JOBS-1:0][15:0] passes_r;
  logic [NUM_JOBS-1:0][15:0] drops_r;
  logic [NUM_JOBS-1:0][COUNT_W:0] data_done_r;
  logic signed [NUM_JOBS-1:0][OUTSTANDING_W-1:0] outstanding_r;
  logic [NUM_JOBS-1:0][7:0] window_r;
  logic [NUM_JOBS-1:0][7:0] read_error_r;
  logic [NUM_JOBS-1:0][7:0] write_error_r;
  logic [NUM_JOBS-1:0] data_bad_r;
  logic [NUM_JOBS-1:0] harq_bad_r;
  cycle_t [NUM_JOBS-1:0] first_time_r;
  end_kind_e [NUM_JOBS-1:0] end_kind_r;

  // admission
  logic immediate;
  logic start_event;
  logic [NUM_JOBS-1:0] free_slots;
  logic slot_found;
  job_t slot;
  logic [CW_W:0] free_cw_r;
  cw_t alloc_r;
  logic admit_room;
  record_t admit_record;
  logic admit;
  logic immediate_valid_r;
  completion_t immediate_r;

  // frame records
  logic [RECORDS-1:0] record_busy;
  logic frame_start;
  record_t frame_start_record;
  logic [RECORDS-1:0] orphan;
  logic [RECORDS-1:0] frame_end;
  logic deadline_valid;
  record_t deadline_record;
  cycle_t deadline;
  logic [RECORDS-1:0] record_input_error;
  logic [RECORDS-1:0][15:0] record_overflow;
  logic retire;
  record_t retire_record;
  logic [CW_W:0] retire_cw;
  logic records_full;

  // events per job
  logic [NUM_JOBS-1:0] ready_hit;
  logic [NUM_JOBS-1:0] result_hit;
  logic [NUM_JOBS-1:0] done_hit;
  logic [NUM_JOBS-1:0] reserve_hit;
  logic [NUM_JOBS-1:0] skip_hit;
  logic [NUM_JOBS-1:0] abort_hit;
  logic [NUM_JOBS-1:0] watchdog_hit;
  logic [NUM_JOBS-1:0] pushed;
  logic [NUM_JOBS-1:0] finished;
  logic [NUM_JOBS-1:0] decided;
  logic abort_miss_r;
  logic result_take;
  logic result_engine;
  logic result_priority_r;
  decode_result_t result;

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

  // dispatch
  logic [NUM_JOBS-1:0] candidate;
  job_param_t admit_param;

  // completions
  logic [NUM_JOBS-1:0] done_jobs;
  logic done_found;
  job_t done_job;
  logic compl_load;
  logic compl_valid_r;
  completion_t compl_r;
  completion_t job_compl;

  // admission
  assign immediate   = i_job.late || i_job.reason != INVALID_NONE;
  assign start_event = i_event.valid && i_event.kind == EVENT_FRAME_START;
  assign free_slots  = ~valid_r;

  always_comb begin
    slot_found = 1'b0;
    slot = '0;
    for (int job = NUM_JOBS - 1; job >= 0; job--) begin
      if (free_slots[job]) begin
        slot_found = 1'b1;
        slot = job_t'(job);
      end
    end
  end

  // Admission waits for a free slot, enough codeword indices and a frame
  // record, and is closed in the cycle of a frame start.
  always_comb begin
    if (immediate) begin
      o_job_ready = i_rst_n && !immediate_valid_r;
    end else begin
      o_job_ready = i_rst_n && !start_event && slot_found && admit_room &&
          free_cw_r >= (CW_W + 1)'(i_job.desc.num_cw);
    end
  end

  assign admit = i_job_valid && o_job_ready && !immediate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      immediate_valid_r <= 1'b0;
      immediate_r <= '0;
    end else if (i_job_valid && o_job_ready && immediate) begin
      immediate_valid_r <= 1'b1;
      immediate_r <= '0;
      immediate_r.tag <= i_job.desc.tag;
      immediate_r.user <= i_job.desc.user;
      immediate_r.frame_id <= i_job.desc.frame_id;
      immediate_r.status <= i_job.late ? STATUS_LATE : STATUS_INVALID;
      immediate_r.num_cw <= i_job.desc.num_cw;
      immediate_r.invalid_reason <= i_job.late ? INVALID_NONE : i_job.reason;
      immediate_r.done_time <= i_cycle;
    end else if (compl_load && !done_found) begin
      immediate_valid_r <= 1'b0;
    end
  end

  // codeword indices, allocated as a ring and freed in frame order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cw_r <= (CW_W + 1)'(NUM_CW);
      alloc_r   <= '0;
    end else begin
      free_cw_r <= free_cw_r - (admit ? (CW_W + 1)'(i_job.desc.num_cw) : '0) +
          (retire ? retire_cw : '0);
      if (admit) begin
        alloc_r <= alloc_r + CW_W'(i_job.desc.num_cw);
      end
    end
  end

  assign admit_param.rv = i_job.desc.rv;
  assign admit_param.new_data = i_job.desc.new_data;
  assign admit_param.e_len = i_job.desc.e_len;
  assign admit_param.harq_in_addr = i_job.desc.harq_in_addr;
  assign admit_param.harq_out_addr = i_job.desc.harq_out_addr;
  assign admit_param.out_addr = i_job.desc.out_addr;
  assign admit_param.out_beats = i_job.out_beats;
  assign admit_param.harq_beats = i_job.harq_beats;

  // frame records
  always_comb begin
    record_busy = '0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (valid_r[job] && phase_r[job] != PHASE_STOPPED) begin
        record_busy[record_r[job]] = 1'b1;
      end
    end
  end

  bnc_frame_table #(
      .RECORDS(RECORDS)
  ) u_frame_table (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cycle           (i_cycle),
      .i_latency         (i_latency_budget),
      .i_event           (i_event),
      .i_chan_frame      (i_chan_frame),
      .i_sweep_done_valid(i_sweep_done_valid),
      .i_sweep_done      (i_sweep_done),
      .i_admit           (admit),
      .i_admit_frame     (i_job.desc.frame_id),
      .i_admit_cw        (i_job.desc.num_cw),
      .o_admit_room      (admit_room),
      .o_admit_record    (admit_record),
      .i_busy            (record_busy),
      .o_start           (frame_start),
      .o_start_record    (frame_start_record),
      .o_orphan          (orphan),
      .o_end             (frame_end),
      .o_deadline_valid  (deadline_valid),
      .o_deadline_record (deadline_record),
      .o_deadline        (deadline),
      .o_input_error     (record_input_error),
      .o_overflow        (record_overflow),
      .o_retire          (retire),
      .o_retire_record   (retire_record),
      .o_retire_cw       (retire_cw),
      .o_weight_release  (o_weight_release),
      .o_full            (records_full)
  );

  // per-job events
  assign result_engine = (i_result_valid[1] && (!i_result_valid[0] || result_priority_r));
  assign result_take = i_result_valid != '0;
  assign result = i_result[result_engine];

  always_comb begin
    o_result_ready = '0;
    o_result_ready[result_engine] = i_rst_n && result_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_priority_r <= 1'b0;
    end else if (result_take) begin
      result_priority_r <= !result_engine;
    end
  end

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      ready_hit[job] = i_cw_ready_valid && i_cw_ready.job == job_t'(job) && valid_r[job] &&
          phase_r[job] == PHASE_RUN;
      result_hit[job] = result_take && result.job == job_t'(job);
      done_hit[job] = i_dma_done_valid && i_dma_done.job == job_t'(job) && valid_r[job];
      abort_hit[job] = i_abort_valid && valid_r[job] && tag_r[job] == i_abort_tag &&
          (phase_r[job] == PHASE_WAIT || phase_r[job] == PHASE_RUN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_miss_r <= 1'b0;
    end else begin
      abort_miss_r <= i_abort_valid && abort_hit == '0;
    end
  end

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
      notify_r <= '0;
    end else begin
      notify_r <= (notify_r & ~notify_grant) | notify_set;
      for (int job = 0; job < NUM_JOBS; job++) begin
        // outcome, with abort ahead of watchdog ahead of input errors
        case (phase_r[job])
          PHASE_WAIT, PHASE_RUN: begin
            if (abort_hit[job]) begin
              phase_r[job] <= PHASE_DRAIN;
              end_kind_r[job] <= END_ABORT;
            end else if (watchdog_hit[job]) begin
              phase_r[job] <= PHASE_DRAIN;
              end_kind_r[job] <= END_WATCHDOG;
            end else if (frame_end[record_r[job]]) begin
              phase_r[job] <= PHASE_DRAIN;
              end_kind_r[job] <= END_INPUT;
            end else if (phase_r[job] == PHASE_WAIT && orphan[record_r[job]]) begin
              phase_r[job] <= PHASE_DONE;
              end_kind_r[job] <= END_INPUT;
            end else if (phase_r[job] == PHASE_WAIT && frame_start &&
                         frame_start_record == record_r[job]) begin
              phase_r[job] <= PHASE_RUN;
            end else if (phase_r[job] == PHASE_RUN && finished[job]) begin
              phase_r[job] <= PHASE_DONE;
            end
          end
          PHASE_DRAIN: begin
            if (issued_r[job] == results_r[job] && outstanding_r[job] == '0) begin
              phase_r[job] <= PHASE_DONE;
            end
          end
          PHASE_DONE: begin
            if (pushed[job]) begin
              phase_r[job] <= PHASE_STOPPED;
            end
          end
          default: ;
        endcase

        if (retire && valid_r[job] && record_r[job] == retire_record) begin
          valid_r[job] <= 1'b0;
        end

        if (deadline_valid && valid_r[job] && record_r[job] == deadline_record) begin
          deadline_valid_r[job] <= 1'b1;
        end

        if (admit && slot == job_t'(job)) begin
          valid_r[job] <= 1'b1;
          phase_r[job] <= PHASE_WAIT;
          end_kind_r[job] <= END_NONE;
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
      finished[job] = final_r[job] == num_cw_r[job] && issued_r[job] == results_r[job] &&
          outstanding_r[job] == '0;
      if (valid_r[job] && (phase_r[job] == PHASE_WAIT || phase_r[job] == PHASE_RUN)) begin
        notify_set[job] = abort_hit[job] || watchdog_hit[job] || frame_end[record_r[job]];
        decided[job] = notify_set[job] || (phase_r[job] == PHASE_WAIT && orphan[record_r[job]]) ||
            (phase_r[job] == PHASE_RUN && finished[job]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (admit && slot == job_t'(job)) begin
        time_r[job] <= i_cycle;
      end else if (decided[job]) begin
        time_r[job] <= i_cycle;
      end
      if (deadline_valid && record_r[job] == deadline_record) begin
        deadline_r[job] <= deadline;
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
    end else if (admit) begin
      tag_r[slot] <= i_job.desc.tag;
      user_r[slot] <= i_job.desc.user;
      frame_r[slot] <= i_job.desc.frame_id;
      modulation_r[slot] <= i_job.desc.modulation;
      layer_mask_r[slot] <= i_job.desc.layer_mask;
      last_range_r[slot] <= i_job.desc.last_range;
      ranges_r[slot] <= i_job.desc.ranges;
      cw_base_r[slot] <= alloc_r;
      num_cw_r[slot] <= i_job.desc.num_cw;
      columns_r[slot] <= symbol_columns(i_job.desc.e_len, i_job.desc.modulation);
      code_r[slot] <= i_job.desc.code;
      rv_r[slot] <= i_job.desc.rv;
      record_r[slot] <= admit_record;
    end
  end

  // counters
  always_ff @(posedge i_clk) begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (admit && slot == job_t'(job)) begin
        ready_r[job] <= '0;
        next_r[job] <= '0;
        issued_r[job] <= '0;
        results_r[job] <= '0;
        final_r[job] <= '0;
        crc_r[job] <= '0;
        passes_r[job] <= '0;
        drops_r[job] <= '0;
        data_done_r[job] <= '0;
        outstanding_r[job] <= '0;
        window_r[job] <= '0;
        read_error_r[job] <= '0;
        write_error_r[job] <= '0;
        data_bad_r[job] <= 1'b0;
        harq_bad_r[job] <= 1'b0;
        first_time_r[job] <= '0;
      end else begin
        // codewords reported by rate recovery, in index order
        if (ready_hit[job]) begin
          ready_r[job] <= ready_r[job] + 1'b1;
          if (i_cw_ready.dropped) begin
            drops_r[job] <= saturate16(drops_r[job], 1'b1);
          end
        end

        // dispatch
        if (reserve_hit[job] || skip_hit[job]) begin
          next_r[job] <= next_r[job] + 1'b1;
        end
        if (reserve_hit[job]) begin
          issued_r[job] <= issued_r[job] + 1'b1;
        end

        // decode results
        if (result_hit[job]) begin
          results_r[job] <= results_r[job] + 1'b1;
          if (!result.dropped) begin
            passes_r[job] <= saturate16(passes_r[job], 1'b1);
            if (result.crc_ok) begin
              crc_r[job] <= crc_r[job] + 1'b1;
            end
          end
        end
        final_r[job] <= final_r[job] + count_t'(result_hit[job]) +
            count_t'(ready_hit[job] && i_cw_ready.dropped);

        // Writes are counted when a result announces them and again when
        // their responses arrive, in either order.
        outstanding_r[job] <= outstanding_r[job] +
            ((result_hit[job] && !result.dropped) ?
            OUTSTANDING_W'(1) + OUTSTANDING_W'(result.harq_written) : '0) -
            ((done_hit[job] && !i_dma_done.is_read) ? OUTSTANDING_W'(1) : '0);

        // write and read responses
        if (done_hit[job]) begin
          window_r[job] <= saturate8(window_r[job], i_dma_done.window);
          if (i_dma_done.is_read) begin
            read_error_r[job] <= saturate8(read_error_r[job], i_dma_done.error);
          end else begin
            write_error_r[job] <= saturate8(write_error_r[job], i_dma_done.error);
          end
          if (!i_dma_done.is_read && i_dma_done.client != 2'(DMA_WRITER_HARQ)) begin
            data_done_r[job] <= data_done_r[job] + 1'b1;
            if (data_done_r[job] + 1'b1 == (COUNT_W + 1)'(num_cw_r[job])) begin
              first_time_r[job] <= i_cycle;
            end
          end
        end

        // validity of the outputs
        if (done_hit[job] && (i_dma_done.error || i_dma_done.window)) begin
          if (!i_dma_done.is_read && i_dma_done.client != 2'(DMA_WRITER_HARQ)) begin
            data_bad_r[job] <= 1'b1;
          end else begin
            harq_bad_r[job] <= 1'b1;
          end
        end
        if (ready_hit[job] && (i_cw_ready.dropped || i_cw_ready.partial)) begin
          harq_bad_r[job] <= 1'b1;
        end
        if (result_hit[job] && !result.dropped && !result.crc_ok && !result.harq_written) begin
          harq_bad_r[job] <= 1'b1;
        end
      end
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

  // first passes in earliest-deadline order
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      candidate[job] = valid_r[job] && phase_r[job] == PHASE_RUN && deadline_valid_r[job] &&
          ready_r[job] != next_r[job];
    end
  end

  bnc_dispatch u_dispatch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_candidate    (candidate),
      .i_deadline     (deadline_r),
      .i_next         (next_r),
      .i_cw_base      (cw_base_r),
      .i_user         (user_r),
      .i_code         (code_r),
      .i_modulation   (modulation_r),
      .i_admit        (admit),
      .i_admit_slot   (slot),
      .i_admit_param  (admit_param),
      .i_mark         (i_cw_ready_valid && ready_hit != '0),
      .i_mark_cw      (i_cw_ready.cw),
      .i_mark_dropped (i_cw_ready.dropped),
      .o_reserve      (reserve_hit),
      .o_skip         (skip_hit),
      .o_decode_valid (o_decode_valid),
      .i_decode_ready (i_decode_ready),
      .o_decode       (o_decode),
      .i_result_take  (result_take),
      .i_result_engine(result_engine)
  );

  // completions
  always_comb begin
    done_found = 1'b0;
    done_job   = '0;
    for (int job = NUM_JOBS - 1; job >= 0; job--) begin
      done_jobs[job] = valid_r[job] && phase_r[job] == PHASE_DONE;
      if (done_jobs[job]) begin
        done_found = 1'b1;
        done_job   = job_t'(job);
      end
    end
  end

  assign compl_load = (!compl_valid_r || i_compl_ready) && (done_found || immediate_valid_r);

  always_comb begin
    pushed = '0;
    if (compl_load && done_found) begin
      pushed[done_job] = 1'b1;
    end
  end

  always_comb begin
    logic input_error;
    job_compl = '0;
    input_error = end_kind_r[done_job] == END_INPUT || record_input_error[record_r[done_job]];
    job_compl.tag = tag_r[done_job];
    job_compl.user = user_r[done_job];
    job_compl.frame_id = frame_r[done_job];
    job_compl.num_cw = num_cw_r[done_job];
    job_compl.crc_pass = crc_r[done_job];
    job_compl.decode_fail = num_cw_r[done_job] - crc_r[done_job];
    job_compl.passes = passes_r[done_job];
    job_compl.overflow_count = record_overflow[record_r[done_job]];
    job_compl.drop_count = drops_r[done_job];
    job_compl.window_count = window_r[done_job];
    job_compl.read_error_count = read_error_r[done_job];
    job_compl.write_error_count = write_error_r[done_job];
    job_compl.invalid_reason = INVALID_NONE;
    job_compl.harq_valid = !harq_bad_r[done_job];
    job_compl.data_valid = !data_bad_r[done_job] &&
        data_done_r[done_job] >= (COUNT_W + 1)'(num_cw_r[done_job]);
    job_compl.input_error = input_error;
    job_compl.first_pass_time = first_time_r[done_job];
    job_compl.done_time = time_r[done_job];
    job_compl.extra_passes = '0;
    if (end_kind_r[done_job] == END_ABORT) begin
      job_compl.status = STATUS_ABORT;
    end else if (end_kind_r[done_job] == END_WATCHDOG) begin
      job_compl.status = STATUS_WATCHDOG;
    end else if (input_error) begin
      job_compl.status = STATUS_INPUT_ERROR;
    end else if (window_r[done_job] != '0) begin
      job_compl.status = STATUS_WINDOW;
    end else if (read_error_r[done_job] != '0 || write_error_r[done_job] != '0) begin
      job_compl.status = STATUS_AXI_ERROR;
    end else if (drops_r[done_job] != '0) begin
      job_compl.status = STATUS_QUOTA;
    end else if (crc_r[done_job] != num_cw_r[done_job]) begin
      job_compl.status = STATUS_DECODE_FAIL;
    end else begin
      job_compl.status = STATUS_OK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compl_valid_r <= 1'b0;
      compl_r <= '0;
    end else if (compl_load) begin
      compl_valid_r <= 1'b1;
      compl_r <= done_found ? job_compl : immediate_r;
    end else if (i_compl_ready) begin
      compl_valid_r <= 1'b0;
    end
  end

  assign o_compl_valid = compl_valid_r && i_rst_n;
  assign o_compl = compl_r;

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
      o_jobs[job].release_due = 1'b0;
      o_jobs[job].stopped = phase_r[job] == PHASE_STOPPED;
    end
  end

  assign o_abort_miss = abort_miss_r;
  assign o_abort_job_valid = abort_job_valid_r;
  assign o_abort_job = abort_job_r;

  // inputs for extra passes and quotas, not used until those are built
  logic unused_inputs;

  assign unused_inputs = ^{i_users, i_weight_progress, i_publish_valid, i_publish, i_pass_ready,
                           i_pass_done_valid, i_pass_done, i_cw_ready.extra, result.extrinsic_sent,
                           i_dma_done.user, result.cw, result.engine, result.iterations};

  // soft symbols and extra passes are not built yet
  assign o_cw_soft = '0;
  assign o_pass_valid = 1'b0;
  assign o_pass = '0;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_compl_valid && !i_compl_ready |=> o_compl_valid && $stable(
      o_compl
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decode_valid && !i_decode_ready |=> o_decode_valid && $stable(
      o_decode
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pushed));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_cw_r <= (CW_W + 1)'(NUM_CW));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_hit != '0 |-> i_cw_ready.cw == cw_base_r[i_cw_ready.job] +
      CW_W'(ready_r[i_cw_ready.job]));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_hit != '0 |-> ready_r[i_cw_ready.job] != num_cw_r[i_cw_ready.job]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_take |-> valid_r[result.job] && issued_r[result.job] != results_r[result.job]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dma_done_valid |-> valid_r[i_dma_done.job] && phase_r[i_dma_done.job] != PHASE_STOPPED);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_event |-> !records_full);

  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_job_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        retire && valid_r[job] && record_r[job] == retire_record |->
        phase_r[job] == PHASE_STOPPED);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[job] |-> issued_r[job] >= results_r[job] && final_r[job] <= num_cw_r[job]);

    // a job that left the job table never completes again
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        phase_r[job] == PHASE_STOPPED |=> phase_r[job] == PHASE_STOPPED || !valid_r[job] ||
        $past(
        admit && slot == job_t'(job)
    ));
  end

`ifndef SYNTHESIS
  // completion and progress, proved at the ports by formal/bnc_scheduler_fv.sv
  localparam int WATCHDOG_SLACK = 40;

  logic [NUM_JOBS-1:0] ever_admitted_r;
  logic [NUM_JOBS-1:0] formed_r;
  cycle_t limit_r;
  cycle_t limit_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ever_admitted_r <= '0;
      formed_r <= '0;
      limit_r <= i_watchdog_limit;
      limit_cycle_r <= i_cycle;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (admit && slot == job_t'(job)) begin
          ever_admitted_r[job] <= 1'b1;
          formed_r[job] <= 1'b0;
        end else if (pushed[job]) begin
          formed_r[job] <= 1'b1;
        end
      end
      limit_r <= i_watchdog_limit;
      if (i_watchdog_limit != limit_r) begin
        limit_cycle_r <= i_cycle;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decode_valid |-> valid_r[o_decode.job] && phase_r[o_decode.job] != PHASE_STOPPED &&
      issued_r[o_decode.job] != results_r[o_decode.job]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decode_valid |-> count_t'(o_decode.cw - cw_base_r[o_decode.job]) < num_cw_r[o_decode.job]);

  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_progress_checks
    cycle_t elapsed;

    // The watchdog limit can change under a live job, so the bound also
    // restarts at the last change.
    assign elapsed = (i_cycle - time_r[job]) < (i_cycle - limit_cycle_r) ?
        i_cycle - time_r[job] : i_cycle - limit_cycle_r;

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pushed[job] |-> ever_admitted_r[job] && !formed_r[job]);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[job] && (phase_r[job] == PHASE_WAIT || phase_r[job] == PHASE_RUN) &&
        i_watchdog_limit != '0 && i_watchdog_limit == limit_r |->
        elapsed <= i_watchdog_limit + cycle_t'(WATCHDOG_SLACK));
  end
`endif

endmodule
