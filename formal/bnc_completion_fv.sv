module bnc_completion_fv
  import bnc_pkg::*;
  import bnc_control_pkg::*;
(
    input logic                  i_clk,
    input cycle_t                i_cycle,
    input cycle_t                i_watchdog_limit,
    input logic                  i_admit,
    input job_t                  i_admit_slot,
    input logic   [        15:0] i_tag,
    input logic   [         3:0] i_admit_record,
    input logic   [NUM_JOBS-1:0] i_abort_hit,
    input logic                  i_frame_start,
    input logic   [         3:0] i_frame_start_record,
    input logic   [        15:0] i_orphan,
    input logic   [        15:0] i_frame_end,
    input logic                  i_retire,
    input logic   [         3:0] i_retire_record,
    input logic   [NUM_JOBS-1:0] i_settled,
    input logic   [NUM_JOBS-1:0] i_closed,
    input logic                  i_immediate,
    input logic                  i_late,
    input logic                  i_compl_ready,
    input job_t                  i_tracked
);

  localparam int RECORDS = 16;

  logic rst_n;
  host_job_t job;
  logic admit;
  logic retire;
  logic [RECORDS-1:0] busy;
  logic immediate_load;
  logic [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] final_count;
  logic [NUM_JOBS-1:0] valid;
  phase_e [NUM_JOBS-1:0] phase;
  end_kind_e [NUM_JOBS-1:0] end_kind;
  logic [NUM_JOBS-1:0][3:0] record;
  logic [NUM_JOBS-1:0][15:0] tag;
  logic [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] num_cw;
  cycle_t [NUM_JOBS-1:0] job_time;
  logic [NUM_JOBS-1:0] pushed;
  logic immediate_valid;
  logic compl_valid;
  completion_t compl;

  // reset in the first cycle only
  logic reset_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_done_r <= 1'b1;
  end

  assign rst_n = reset_done_r;

  always_comb begin
    job = '0;
    job.desc.tag = i_tag;
    job.late = i_late;
    job.reason = i_late ? INVALID_NONE : INVALID_RANGES;
  end

  // admission and release follow the scheduler: a free slot only, and a
  // record leaves only when none of its valid jobs is short of STOPPED
  assign admit = i_admit && !valid[i_admit_slot];

  always_comb begin
    busy = '0;
    for (int slot = 0; slot < NUM_JOBS; slot++) begin
      if (valid[slot] && phase[slot] != PHASE_STOPPED) begin
        busy[record[slot]] = 1'b1;
      end
    end
  end

  assign retire = i_retire && !busy[i_retire_record];
  assign immediate_load = i_immediate && !immediate_valid;

  // results, writes, detections and publish reports reduced to one bit a slot
  always_comb begin
    for (int slot = 0; slot < NUM_JOBS; slot++) begin
      final_count[slot] = i_settled[slot] ? num_cw[slot] : ~num_cw[slot];
    end
  end

  bnc_job_table u_job_table (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_cycle             (i_cycle),
      .i_watchdog_limit    (i_watchdog_limit),
      .i_admit             (admit),
      .i_admit_slot        (i_admit_slot),
      .i_job               (job),
      .i_admit_base        ('0),
      .i_admit_record      (i_admit_record),
      .i_abort_hit         (i_abort_hit),
      .i_frame_start       (i_frame_start),
      .i_frame_start_record(i_frame_start_record),
      .i_orphan            (i_orphan),
      .i_frame_end         (i_frame_end),
      .i_deadline_valid    (1'b0),
      .i_deadline_record   ('0),
      .i_deadline          ('0),
      .i_retire            (retire),
      .i_retire_record     (i_retire_record),
      .i_issued            ('0),
      .i_results           ('0),
      .i_final             (final_count),
      .i_outstanding       ('0),
      .i_detect_open       (~i_settled),
      .i_closed            (i_closed),
      .i_publish_open      ('0),
      .i_pushed            (pushed),
      .i_release_due       ('0),
      .o_valid             (valid),
      .o_phase             (phase),
      .o_end_kind          (end_kind),
      .o_record            (record),
      .o_tag               (tag),
      .o_user              (),
      .o_frame             (),
      .o_modulation        (),
      .o_cw_base           (),
      .o_num_cw            (num_cw),
      .o_columns           (),
      .o_code              (),
      .o_time              (job_time),
      .o_deadline          (),
      .o_deadline_valid    (),
      .o_abort_job_valid   (),
      .o_abort_job         (),
      .o_jobs              ()
  );

  bnc_job_account #(
      .CODEWORDS(4)
  ) u_job_account (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_cycle             (i_cycle),
      .i_immediate_load    (immediate_load),
      .i_job               (job),
      .i_admit             (admit),
      .i_admit_slot        (i_admit_slot),
      .i_valid             (valid),
      .i_phase             (phase),
      .i_end_kind          (end_kind),
      .i_record            (record),
      .i_tag               (tag),
      .i_user              ('0),
      .i_frame             ('0),
      .i_cw_base           ('0),
      .i_num_cw            (num_cw),
      .i_time              (job_time),
      .i_record_input_error('0),
      .i_record_overflow   ('0),
      .i_ready_hit         ('0),
      .i_result_hit        ('0),
      .i_done_hit          ('0),
      .i_reserve_hit       ('0),
      .i_skip_hit          ('0),
      .i_queue_push        (1'b0),
      .i_queue_job         ('0),
      .i_result_take       (1'b0),
      .i_result            ('0),
      .i_result_extra      (1'b0),
      .i_final_add         ('0),
      .i_drop_add          ('0),
      .i_drop_undecoded    ('0),
      .i_closed_final      ('0),
      .i_closed_drops      ('0),
      .i_cw_ready_valid    (1'b0),
      .i_cw_ready          ('0),
      .i_dma_done          ('0),
      .o_ready             (),
      .o_next              (),
      .o_issued            (),
      .o_results           (),
      .o_final             (),
      .o_outstanding       (),
      .o_pushed            (pushed),
      .o_immediate_valid   (immediate_valid),
      .o_compl_valid       (compl_valid),
      .i_compl_ready       (i_compl_ready),
      .o_compl             (compl)
  );

  // tracked slot: its admissions, the completion formed for the latest one,
  // and whether the output register holds one of its completions
  job_t tracked_r;
  logic admitted_r;
  logic formed_r;
  logic taken_r;
  logic holding_r;
  logic holding_current_r;
  logic [15:0] tag_r;
  logic [15:0] held_tag_r;
  logic [15:0] tracked_tag;
  logic admit_tracked;
  logic handshake;

  assign admit_tracked = admit && i_admit_slot == tracked_r;
  assign handshake = compl_valid && i_compl_ready;
  assign tracked_tag = tag[tracked_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tracked_r <= i_tracked;
      admitted_r <= 1'b0;
      formed_r <= 1'b0;
      taken_r <= 1'b0;
      holding_r <= 1'b0;
      holding_current_r <= 1'b0;
      tag_r <= '0;
      held_tag_r <= '0;
    end else begin
      if (admit_tracked) begin
        admitted_r <= 1'b1;
        formed_r <= 1'b0;
        taken_r <= 1'b0;
        tag_r <= i_tag;
      end else if (pushed[tracked_r]) begin
        formed_r <= 1'b1;
      end
      if (handshake && holding_current_r && !admit_tracked) begin
        taken_r <= 1'b1;
      end
      if (pushed[tracked_r]) begin
        holding_r <= 1'b1;
        holding_current_r <= 1'b1;
        held_tag_r <= tracked_tag;
      end else begin
        if (handshake) begin
          holding_r <= 1'b0;
          holding_current_r <= 1'b0;
        end
        if (admit_tracked) begin
          holding_current_r <= 1'b0;
        end
      end
    end
  end

  // properties, in the form the proof takes
  always_comb begin
    if (rst_n) begin
      // at most one completion per admission, and none without one
      assert (!pushed[tracked_r] || (admitted_r && !formed_r));
      // the slot is admitted again only after the completion was formed
      assert (!admit_tracked || !admitted_r || formed_r);
      // a formed completion waits in the output register until it is taken
      assert (!holding_r || (compl_valid && compl.tag == held_tag_r));
      // it carries the tag of the job
      assert (!pushed[tracked_r] || tracked_tag == tag_r);
    end
  end

  // strengthening invariants
  always_comb begin
    if (rst_n) begin
      assert (admitted_r || !valid[tracked_r]);
      assert (!admitted_r || !valid[tracked_r] || formed_r == (phase[tracked_r] == PHASE_STOPPED));
      assert (!admitted_r || valid[tracked_r] || formed_r);
      assert (!admitted_r || tracked_tag == tag_r);
      assert (!formed_r || taken_r || holding_current_r);
      assert (!holding_current_r || (holding_r && formed_r && !taken_r));
      assert (!taken_r || formed_r);
      assert (!holding_r || compl_valid);
    end
  end

`ifndef FORMAL_PROBES
  // the same properties as sequences
  assert property (@(posedge i_clk) disable iff (!rst_n)
      pushed[tracked_r] |-> admitted_r && !formed_r && tracked_tag == tag_r);

  assert property (@(posedge i_clk) disable iff (!rst_n) admit_tracked && admitted_r |-> formed_r);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      pushed[tracked_r] |=> compl_valid && compl.tag == $past(
      tracked_tag
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      holding_r && !i_compl_ready |=> compl_valid && compl.tag == held_tag_r);
`endif

  cover property (@(posedge i_clk) disable iff (!rst_n) admit_tracked && admitted_r && taken_r);

endmodule
