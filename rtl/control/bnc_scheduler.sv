module bnc_scheduler
  import bnc_pkg::*;
#(
    parameter int CODEWORDS = NUM_CW
) (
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
    output logic o_start_room,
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

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  import bnc_control_pkg::*;

  localparam int RECORDS = 16;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int COUNT_W = NUM_CW_JOB_W;
  localparam int OUTSTANDING_W = 11;
  localparam cw_t CW_MASK = cw_t'(CODEWORDS - 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RECORD_W-1:0] record_t;

  // job table
  logic [NUM_JOBS-1:0] valid_r;
  phase_e [NUM_JOBS-1:0] phase_r;
  end_kind_e [NUM_JOBS-1:0] end_kind_r;
  record_t [NUM_JOBS-1:0] record_r;
  logic [NUM_JOBS-1:0][15:0] tag_r;
  user_t [NUM_JOBS-1:0] user_r;
  frame_id_t [NUM_JOBS-1:0] frame_r;
  modulation_e [NUM_JOBS-1:0] modulation_r;
  cw_t [NUM_JOBS-1:0] cw_base_r;
  count_t [NUM_JOBS-1:0] num_cw_r;
  logic [NUM_JOBS-1:0][COLUMN_W-1:0] columns_r;
  logic [NUM_JOBS-1:0][CODE_W-1:0] code_r;
  cycle_t [NUM_JOBS-1:0] time_r;
  cycle_t [NUM_JOBS-1:0] deadline_r;
  logic [NUM_JOBS-1:0] deadline_valid_r;

  // counters
  count_t [NUM_JOBS-1:0] ready_r;
  count_t [NUM_JOBS-1:0] next_r;
  count_t [NUM_JOBS-1:0] issued_r;
  count_t [NUM_JOBS-1:0] results_r;
  count_t [NUM_JOBS-1:0] final_r;
  logic signed [NUM_JOBS-1:0][OUTSTANDING_W-1:0] outstanding_r;

  // admission
  host_job_t admit_job;
  logic job_taken;
  logic job_ready_r;
  logic job_ready_nxt;
  logic job_held_r;
  host_job_t job_hold_r;
  logic admissible;
  logic immediate;
  logic offer_immediate;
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

  // frame records
  logic [RECORDS-1:0] record_busy;
  logic [RECORDS-1:0] record_reading;
  logic [RECORDS-1:0] record_detecting;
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
  logic [RECORDS-1:0][SLOTS_W-1:0] record_slots_left;
  logic [RECORDS-1:0] record_release_due;
  logic [RECORDS-1:0] record_release_due_next;
  logic [RECORDS-1:0] record_swept;
  logic [RECORDS-1:0] record_slot_reused;
  logic [SLOTS_W-1:0] catchup;
  logic catchup_settling;
  logic [NUM_JOBS-1:0] job_stopping;

  // passes per codeword
  logic [NUM_JOBS-1:0] job_wait;
  logic [NUM_JOBS-1:0] job_run;
  logic [NUM_JOBS-1:0] job_release_due;
  logic [NUM_JOBS-1:0] port_release_due_r;
  logic [NUM_JOBS-1:0][COLUMN_W-1:0] port_columns_r;
  job_alloc_t [NUM_JOBS-1:0] table_jobs;
  logic [NUM_JOBS-1:0][SLOTS_W-1:0] job_slots_left;
  logic [NUM_JOBS-1:0] job_sweeping;
  logic [NUM_JOBS-1:0] extra_ready;
  logic [NUM_JOBS-1:0] first_report;
  logic [NUM_JOBS-1:0] publish_open;
  logic result_extra;
  logic queue_push;
  cw_t queue_cw;
  job_t queue_job;
  logic [3:0] queue_pass;
  logic queue_taken;
  job_t queue_taken_job;
  logic [NUM_JOBS-1:0][1:0] final_add;
  logic [NUM_JOBS-1:0] drop_add;
  logic [NUM_JOBS-1:0] slot_drop_add;
  logic [NUM_JOBS-1:0] drop_undecoded;
  logic [NUM_JOBS-1:0][COUNT_W-1:0] closed_final;
  logic [NUM_JOBS-1:0][COUNT_W-1:0] closed_drops;
  logic [NUM_JOBS-1:0] detect_open;
  logic [NUM_JOBS-1:0] closed;
  cw_t oldest_cw;
  cw_soft_t [CODEWORDS-1:0] cw_soft;

  // events per job
  logic [NUM_JOBS-1:0] ready_hit;
  logic [NUM_JOBS-1:0] result_hit;
  logic [NUM_JOBS-1:0] done_hit;
  logic [NUM_JOBS-1:0] reserve_hit;
  logic [NUM_JOBS-1:0] skip_hit;
  logic [NUM_JOBS-1:0] abort_hit;
  logic [NUM_JOBS-1:0] pushed;
  logic abort_miss_r;
  logic [NUM_ENGINES-1:0] result_held_r;
  logic [NUM_ENGINES-1:0] result_ready_r;
  decode_result_t [NUM_ENGINES-1:0] result_hold_r;
  logic [NUM_ENGINES-1:0] result_pending;
  logic [NUM_ENGINES-1:0] result_keep;
  decode_result_t [NUM_ENGINES-1:0] result_offer;
  logic result_take;
  logic result_engine;
  logic result_priority_r;
  decode_result_t result;

  // notifications
  logic abort_job_valid_r;
  job_t abort_job_r;

  // dispatch
  logic [NUM_JOBS-1:0] candidate;
  job_param_t admit_param;

  // completions
  logic compl_immediate;

  // port handshakes
  logic compl_valid;
  logic compl_valid_nxt;
  logic compl_valid_port_r;
  logic decode_valid;
  logic decode_valid_nxt;
  logic decode_valid_port_r;
  logic pass_valid;
  logic pass_valid_nxt;
  logic pass_valid_port_r;

  // admission
  assign admit_job       = job_held_r ? job_hold_r : i_job;
  assign job_taken       = i_job_valid && o_job_ready;
  assign offer_immediate = i_job.late || i_job.reason != INVALID_NONE;
  assign immediate       = admit_job.late || admit_job.reason != INVALID_NONE;
  assign start_event     = i_event.valid && i_event.kind == EVENT_FRAME_START;
  assign free_slots      = ~valid_r;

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
  assign admissible = slot_found && admit_room && free_cw_r >= (CW_W + 1)'(admit_job.desc.num_cw);
  assign admit = (job_held_r || (job_taken && !immediate)) && admissible && !start_event;

  // The offer is judged in one cycle and taken in the next, so that o_job_ready
  // comes from a register. Only an admission, an immediate completion or a
  // frame start can take room away in between, and each keeps the ready low. A
  // job taken in the cycle of a frame start waits in job_hold_r. The ready also
  // takes i_rst_n in, so it is low from the first cycle of a reset without a
  // gate after the register.
  always_comb begin
    if (offer_immediate) begin
      job_ready_nxt = !immediate_valid_r;
    end else begin
      job_ready_nxt = !start_event && admissible;
    end
    job_ready_nxt = job_ready_nxt && i_job_valid && !job_taken && !job_held_r;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      job_ready_r <= 1'b0;
      job_held_r  <= 1'b0;
    end else begin
      job_ready_r <= i_rst_n && job_ready_nxt;
      job_held_r  <= (job_held_r || (job_taken && !immediate)) && !admit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_taken) begin
      job_hold_r <= i_job;
    end
  end

  assign o_job_ready = job_ready_r;

  // codeword indices, allocated as a ring and freed in frame order
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      free_cw_r <= (CW_W + 1)'(CODEWORDS);
      alloc_r   <= '0;
    end else begin
      free_cw_r <= free_cw_r - (admit ? (CW_W + 1)'(admit_job.desc.num_cw) : '0) +
          (retire ? retire_cw : '0);
      if (admit) begin
        alloc_r <= (alloc_r + CW_W'(admit_job.desc.num_cw)) & CW_MASK;
      end
    end
  end

  assign admit_param.rv = admit_job.desc.rv;
  assign admit_param.new_data = admit_job.desc.new_data;
  assign admit_param.e_len = admit_job.desc.e_len;
  assign admit_param.harq_in_addr = admit_job.desc.harq_in_addr;
  assign admit_param.harq_out_addr = admit_job.desc.harq_out_addr;
  assign admit_param.out_addr = admit_job.desc.out_addr;
  assign admit_param.out_beats = admit_job.out_beats;
  assign admit_param.harq_beats = admit_job.harq_beats;

  // Frame records. A record's weights can still be read while one of its
  // jobs has a pass in detection, or can be granted one, which needs a
  // codeword that is not final and a job still waiting or running.
  always_comb begin
    record_busy = '0;
    record_reading = '0;
    record_detecting = '0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (valid_r[job] && phase_r[job] != PHASE_STOPPED) begin
        record_busy[record_r[job]] = 1'b1;
      end
      if (valid_r[job] && (phase_r[job] == PHASE_WAIT || phase_r[job] == PHASE_RUN) &&
          final_r[job] != num_cw_r[job]) begin
        record_reading[record_r[job]] = 1'b1;
      end
      if (valid_r[job] && detect_open[job]) begin
        record_detecting[record_r[job]] = 1'b1;
      end
    end
  end

  bnc_frame_table #(
      .RECORDS(RECORDS)
  ) u_frame_table (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_cycle           (i_cycle),
      .i_latency         (i_latency_budget),
      .i_event           (i_event),
      .i_chan_frame      (i_chan_frame),
      .i_sweep_done_valid(i_sweep_done_valid),
      .i_sweep_done      (i_sweep_done),
      .i_admit           (admit),
      .i_admit_frame     (admit_job.desc.frame_id),
      .i_admit_cw        (admit_job.desc.num_cw),
      .o_admit_room      (admit_room),
      .o_admit_record    (admit_record),
      .i_busy            (record_busy),
      .i_reading         (record_reading),
      .i_detecting       (record_detecting),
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
      .o_slots_left      (record_slots_left),
      .o_release_due     (record_release_due),
      .o_release_due_next(record_release_due_next),
      .o_swept           (record_swept),
      .o_slot_reused     (record_slot_reused),
      .o_catchup         (catchup),
      .o_catchup_settling(catchup_settling),
      .o_full            (records_full),
      .o_start_room      (o_start_room)
  );

  // Decode results. An engine's ready is high while its holding register is
  // empty, and a result that loses the arbitration waits there, so a result is
  // taken in the same cycle as it would be with a combinational ready.
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      result_pending[engine] = result_held_r[engine] || i_result_valid[engine];
      result_offer[engine] = result_held_r[engine] ? result_hold_r[engine] : i_result[engine];
    end
  end

  assign result_engine = result_pending[1] && (!result_pending[0] || result_priority_r);
  assign result_take = result_pending != '0;
  assign result = result_offer[result_engine];
  assign result_keep = result_pending & ~(NUM_ENGINES'(1) << result_engine);
  assign o_result_ready = result_ready_r;

  // The ready is a copy of its own, because result_held_r also selects every
  // result field. It takes i_rst_n in to be low from the first cycle of a reset.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      result_priority_r <= 1'b0;
      result_held_r     <= '0;
      result_ready_r    <= {NUM_ENGINES{i_rst_n}};
    end else begin
      if (result_take) begin
        result_priority_r <= !result_engine;
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        result_held_r[engine]  <= result_keep[engine];
        result_ready_r[engine] <= i_rst_n && !result_keep[engine];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (!result_held_r[engine]) begin
        result_hold_r[engine] <= i_result[engine];
      end
    end
  end

  // per-job events
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      ready_hit[job] = i_cw_ready_valid && !i_cw_ready.extra && i_cw_ready.job == job_t'(job) &&
          valid_r[job] && phase_r[job] == PHASE_RUN;
      result_hit[job] = result_take && result.job == job_t'(job);
      done_hit[job] = i_dma_done_valid && i_dma_done.job == job_t'(job) && valid_r[job];
      abort_hit[job] = i_abort_valid && valid_r[job] && tag_r[job] == i_abort_tag &&
          (phase_r[job] == PHASE_WAIT || phase_r[job] == PHASE_RUN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      abort_miss_r <= 1'b0;
    end else begin
      abort_miss_r <= i_abort_valid && abort_hit == '0;
    end
  end
  bnc_job_table #(
      .RECORDS      (RECORDS),
      .OUTSTANDING_W(OUTSTANDING_W)
  ) u_job_table (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_cycle             (i_cycle),
      .i_watchdog_limit    (i_watchdog_limit),
      .i_admit             (admit),
      .i_admit_slot        (slot),
      .i_job               (admit_job),
      .i_admit_base        (alloc_r),
      .i_admit_record      (admit_record),
      .i_abort_hit         (abort_hit),
      .i_frame_start       (frame_start),
      .i_frame_start_record(frame_start_record),
      .i_orphan            (orphan),
      .i_frame_end         (frame_end),
      .i_deadline_valid    (deadline_valid),
      .i_deadline_record   (deadline_record),
      .i_deadline          (deadline),
      .i_retire            (retire),
      .i_retire_record     (retire_record),
      .i_issued            (issued_r),
      .i_results           (results_r),
      .i_final             (final_r),
      .i_outstanding       (outstanding_r),
      .i_detect_open       (detect_open),
      .i_closed            (closed),
      .i_publish_open      (publish_open),
      .i_pushed            (pushed),
      .i_release_due       (port_release_due_r),
      .o_valid             (valid_r),
      .o_phase             (phase_r),
      .o_end_kind          (end_kind_r),
      .o_stopping          (job_stopping),
      .o_record            (record_r),
      .o_tag               (tag_r),
      .o_user              (user_r),
      .o_frame             (frame_r),
      .o_modulation        (modulation_r),
      .o_cw_base           (cw_base_r),
      .o_num_cw            (num_cw_r),
      .o_columns           (columns_r),
      .o_code              (code_r),
      .o_time              (time_r),
      .o_deadline          (deadline_r),
      .o_deadline_valid    (deadline_valid_r),
      .o_abort_job_valid   (abort_job_valid_r),
      .o_abort_job         (abort_job_r),
      .o_jobs              (table_jobs)
  );

  // The column counts of o_jobs are a copy of their own, because the job
  // table's registers also drive the page and slot estimates of every job.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      port_columns_r <= '0;
    end else if (admit) begin
      port_columns_r[slot] <= symbol_columns(admit_job.desc.e_len, admit_job.desc.modulation);
    end
  end

  always_comb begin
    o_jobs = table_jobs;
    for (int job = 0; job < NUM_JOBS; job++) begin
      o_jobs[job].columns = port_columns_r[job];
    end
  end

  assign compl_immediate = job_taken && immediate;

  bnc_job_account #(
      .CODEWORDS    (CODEWORDS),
      .RECORDS      (RECORDS),
      .OUTSTANDING_W(OUTSTANDING_W)
  ) u_job_account (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_cycle             (i_cycle),
      .i_immediate_load    (compl_immediate),
      .i_job               (admit_job),
      .i_admit             (admit),
      .i_admit_slot        (slot),
      .i_valid             (valid_r),
      .i_phase             (phase_r),
      .i_end_kind          (end_kind_r),
      .i_record            (record_r),
      .i_tag               (tag_r),
      .i_user              (user_r),
      .i_frame             (frame_r),
      .i_cw_base           (cw_base_r),
      .i_num_cw            (num_cw_r),
      .i_time              (time_r),
      .i_record_input_error(record_input_error),
      .i_record_overflow   (record_overflow),
      .i_ready_hit         (ready_hit),
      .i_result_hit        (result_hit),
      .i_done_hit          (done_hit),
      .i_reserve_hit       (reserve_hit),
      .i_skip_hit          (skip_hit),
      .i_queue_push        (queue_push),
      .i_queue_job         (queue_job),
      .i_result_take       (result_take),
      .i_result            (result),
      .i_result_extra      (result_extra),
      .i_final_add         (final_add),
      .i_drop_add          (drop_add),
      .i_slot_drop_add     (slot_drop_add),
      .i_drop_undecoded    (drop_undecoded),
      .i_closed_final      (closed_final),
      .i_closed_drops      (closed_drops),
      .i_cw_ready_valid    (i_cw_ready_valid),
      .i_cw_ready          (i_cw_ready),
      .i_dma_done          (i_dma_done),
      .o_ready             (ready_r),
      .o_next              (next_r),
      .o_issued            (issued_r),
      .o_results           (results_r),
      .o_final             (final_r),
      .o_outstanding       (outstanding_r),
      .o_pushed            (pushed),
      .o_immediate_valid   (immediate_valid_r),
      .o_compl_valid       (compl_valid),
      .o_compl_valid_nxt   (compl_valid_nxt),
      .i_compl_ready       (i_compl_ready),
      .o_compl             (o_compl)
  );

  // first passes in earliest-deadline order
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      candidate[job] = valid_r[job] && phase_r[job] == PHASE_RUN && deadline_valid_r[job] &&
          ready_r[job] != next_r[job];
    end
  end

  bnc_dispatch #(
      .CODEWORDS(CODEWORDS)
  ) u_dispatch (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_candidate       (candidate),
      .i_deadline        (deadline_r),
      .i_next            (next_r),
      .i_cw_base         (cw_base_r),
      .i_user            (user_r),
      .i_code            (code_r),
      .i_modulation      (modulation_r),
      .i_admit           (admit),
      .i_admit_slot      (slot),
      .i_admit_param     (admit_param),
      .i_mark            (i_cw_ready_valid && ready_hit != '0),
      .i_mark_cw         (i_cw_ready.cw),
      .i_mark_dropped    (i_cw_ready.dropped),
      .i_queue_push      (queue_push),
      .i_queue_cw        (queue_cw),
      .i_queue_job       (queue_job),
      .i_queue_pass      (queue_pass),
      .i_release_due     (job_release_due),
      .o_queue_taken     (queue_taken),
      .o_queue_taken_job (queue_taken_job),
      .o_reserve         (reserve_hit),
      .o_skip            (skip_hit),
      .o_decode_valid    (decode_valid),
      .o_decode_valid_nxt(decode_valid_nxt),
      .i_decode_ready    (i_decode_ready),
      .o_decode          (o_decode),
      .i_result_take     (result_take),
      .i_result_engine   (result_engine)
  );

  // The valids at the ports are copies of the units' own valids that also take
  // i_rst_n in, so they are low from the first cycle of a reset without a gate
  // after the register. Each differs from its original by that term, which
  // keeps synthesis from merging the two.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      compl_valid_port_r  <= 1'b0;
      decode_valid_port_r <= 1'b0;
      pass_valid_port_r   <= 1'b0;
    end else begin
      compl_valid_port_r  <= i_rst_n && compl_valid_nxt;
      decode_valid_port_r <= i_rst_n && decode_valid_nxt;
      pass_valid_port_r   <= i_rst_n && pass_valid_nxt;
    end
  end

  assign o_compl_valid = compl_valid_port_r;
  assign o_decode_valid = decode_valid_port_r;
  assign o_pass_valid = pass_valid_port_r;

  assign o_abort_miss = abort_miss_r;
  assign o_abort_job_valid = abort_job_valid_r;
  assign o_abort_job = abort_job_r;

  // extra passes, retries and codeword states
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      job_wait[job] = phase_r[job] == PHASE_WAIT;
      job_run[job] = phase_r[job] == PHASE_RUN;
      job_release_due[job] = valid_r[job] && record_release_due[record_r[job]];
      job_slots_left[job] = record_slots_left[record_r[job]];
      job_sweeping[job] = phase_r[job] == PHASE_RUN && !record_swept[record_r[job]];
    end
  end

  // The release flags of o_jobs are registers, formed from the next state of
  // the job table and the frame records, because the flags of the records
  // also steer the weight release. The same registers close jobs for further
  // passes, which keeps the record lookup off the grant. A job is admitted
  // into a record that has not started, and such a record is never due. A
  // valid job's record stays in use until the job leaves with it.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      port_release_due_r <= '0;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (admit && slot == job_t'(job)) begin
          port_release_due_r[job] <= 1'b0;
        end else if (retire && valid_r[job] && record_r[job] == retire_record) begin
          port_release_due_r[job] <= 1'b0;
        end else begin
          port_release_due_r[job] <= valid_r[job] && record_release_due_next[record_r[job]];
        end
      end
    end
  end

  // Reports are decoded per job, so that the report's job number meets the
  // job's registered phase in one gate instead of a 32-way multiplexer. A
  // report can still arrive between a job's outcome and its stop notice, and
  // a dropped one is then counted.
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      logic here;
      here = i_cw_ready_valid && i_cw_ready.job == job_t'(job) && valid_r[job];
      extra_ready[job] = here && i_cw_ready.extra && phase_r[job] != PHASE_STOPPED;
      first_report[job] = here && !i_cw_ready.extra &&
          (phase_r[job] == PHASE_RUN || phase_r[job] == PHASE_DRAIN);
    end
  end

  assign oldest_cw = (alloc_r + CW_W'(free_cw_r)) & CW_MASK;

  bnc_pass_control #(
      .CODEWORDS(CODEWORDS)
  ) u_pass_control (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_admit          (admit),
      .i_admit_slot     (slot),
      .i_admit_base     (alloc_r),
      .i_admit_count    (admit_job.desc.num_cw),
      .i_admit_user     (admit_job.desc.user),
      .i_admit_weight   (admit_job.desc.pass_weight),
      .i_admit_max      (admit_job.desc.max_passes),
      .i_valid          (valid_r),
      .i_wait           (job_wait),
      .i_run            (job_run),
      .i_user           (user_r),
      .i_columns        (columns_r),
      .i_modulation     (modulation_r),
      .i_deadline       (deadline_r),
      .i_deadline_valid (deadline_valid_r),
      .i_release_due    (port_release_due_r),
      .i_slots_left     (job_slots_left),
      .i_sweeping       (job_sweeping),
      .i_stopping       (job_stopping),
      .i_catchup        (catchup),
      .i_catchup_settling(catchup_settling),
      .i_oldest         (oldest_cw),
      .i_users          (i_users),
      .i_notice_valid   (abort_job_valid_r),
      .i_notice_job     (abort_job_r),
      .i_first_ready    (first_report != '0),
      .i_extra_ready    (extra_ready != '0),
      .i_first_jobs     (first_report),
      .i_extra_jobs     (extra_ready),
      .i_cw_ready       (i_cw_ready),
      .i_result_take    (result_take),
      .i_result         (result),
      .i_result_engine  (result_engine),
      .i_result_jobs    ({result_offer[1].job, result_offer[0].job}),
      .o_result_extra   (result_extra),
      .i_publish_valid  (i_publish_valid),
      .i_publish        (i_publish),
      .i_pass_done_valid(i_pass_done_valid),
      .i_pass_done      (i_pass_done),
      .i_queue_taken    (queue_taken),
      .i_queue_taken_job(queue_taken_job),
      .o_queue_push     (queue_push),
      .o_queue_cw       (queue_cw),
      .o_queue_job      (queue_job),
      .o_queue_pass     (queue_pass),
      .o_final_add      (final_add),
      .o_drop_add       (drop_add),
      .o_slot_drop_add  (slot_drop_add),
      .o_drop_undecoded (drop_undecoded),
      .o_closed_final   (closed_final),
      .o_closed_drops   (closed_drops),
      .o_detect_open    (detect_open),
      .o_closed         (closed),
      .o_publish_open   (publish_open),
      .o_cw_soft        (cw_soft),
      .o_pass_valid     (pass_valid),
      .o_pass_valid_nxt (pass_valid_nxt),
      .i_pass_ready     (i_pass_ready),
      .o_pass           (o_pass)
  );

  // indices past a reduced table read as SOFT_NONE
  always_comb begin
    o_cw_soft = '0;
    o_cw_soft[CODEWORDS-1:0] = cw_soft;
  end

  logic unused_inputs;

  assign unused_inputs = ^{i_weight_progress, i_dma_done.user, result.cw, result.engine,
                           result.iterations};

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_job_valid && !o_job_ready |=> !i_job_valid || $stable(i_job));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      job_taken && !immediate && !start_event |-> admit);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_decode_valid && !i_decode_ready |=> o_decode_valid && $stable(
      o_decode
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n) free_cw_r <= (CW_W + 1)'(CODEWORDS));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_dma_done_valid |-> valid_r[i_dma_done.job] && phase_r[i_dma_done.job] != PHASE_STOPPED);

  assert property (@(posedge i_clk) disable iff (!rst_n) start_event |-> !records_full);

  assert property (@(posedge i_clk) disable iff (!rst_n) port_release_due_r == job_release_due);

  assert property (@(posedge i_clk) disable iff (!rst_n) port_columns_r == columns_r);

  // port handshakes against the units' own, and low in the cycle after i_rst_n is sampled low
  assert property (@(posedge i_clk) disable iff (!rst_n)
      rst_n |=> job_ready_r == $past(job_ready_nxt));
  assert property (@(posedge i_clk) disable iff (!rst_n) result_ready_r == ~result_held_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) compl_valid_port_r == compl_valid);
  assert property (@(posedge i_clk) disable iff (!rst_n) decode_valid_port_r == decode_valid);
  assert property (@(posedge i_clk) disable iff (!rst_n) pass_valid_port_r == pass_valid);
  assert property (@(posedge i_clk)
      !i_rst_n |=> !job_ready_r && result_ready_r == '0 && !compl_valid_port_r &&
      !decode_valid_port_r && !pass_valid_port_r);

  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_job_checks
    // the next data symbol overwrites the frame's first slot only after its detection reads
    assert property (@(posedge i_clk) disable iff (!rst_n)
        valid_r[job] && record_slot_reused[record_r[job]] |-> !detect_open[job]);
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_decode_valid |-> valid_r[o_decode.job] && phase_r[o_decode.job] != PHASE_STOPPED &&
      issued_r[o_decode.job] != results_r[o_decode.job]);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_decode_valid |-> count_t'((o_decode.cw - cw_base_r[o_decode.job]) & CW_MASK) <
      num_cw_r[o_decode.job]);
`endif

endmodule
