module bnc_job_table_fv
  import bnc_pkg::*;
  import bnc_control_pkg::*;
#(
    parameter int LIMIT = 8,
    parameter int BOUND = LIMIT + 32
) (
    input logic                i_clk,
    input logic                i_admit,
    input job_t                i_admit_slot,
    input logic [         3:0] i_admit_record,
    input logic [NUM_JOBS-1:0] i_abort_hit,
    input logic                i_frame_start,
    input logic [         3:0] i_frame_start_record,
    input logic [        15:0] i_orphan,
    input logic [        15:0] i_frame_end,
    input logic                i_retire,
    input logic [         3:0] i_retire_record,
    input logic [NUM_JOBS-1:0] i_finish,
    input logic [NUM_JOBS-1:0] i_drained,
    input logic [NUM_JOBS-1:0] i_pushed,
    input job_t                i_tracked
);

  localparam int AGE_W = $clog2(BOUND + 64);

  typedef logic [AGE_W-1:0] age_t;

  logic rst_n;
  cycle_t cycle_r;
  logic admit;
  logic retire;
  logic [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] final_count;
  logic [NUM_JOBS-1:0] closed;
  logic [NUM_JOBS-1:0] pushed;
  logic [NUM_JOBS-1:0] valid;
  phase_e [NUM_JOBS-1:0] phase;
  logic [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] num_cw;
  logic [NUM_JOBS-1:0][3:0] record;
  cycle_t [NUM_JOBS-1:0] job_time;
  logic abort_job_valid;
  job_t abort_job;

  bnc_job_table u_job_table (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_cycle             (cycle_r),
      .i_watchdog_limit    (cycle_t'(LIMIT)),
      .i_admit             (admit),
      .i_admit_slot        (i_admit_slot),
      .i_job               ('0),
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
      .i_detect_open       ('0),
      .i_closed            (closed),
      .i_publish_open      ('0),
      .i_pushed            (pushed),
      .i_release_due       ('0),
      .o_valid             (valid),
      .o_phase             (phase),
      .o_end_kind          (),
      .o_record            (record),
      .o_tag               (),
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
      .o_abort_job_valid   (abort_job_valid),
      .o_abort_job         (abort_job),
      .o_jobs              ()
  );

  // The proof connects these to the watchdog scan after flattening, because
  // the RTL is read apart from this module.
  job_t   watch_index;
  logic   watch_check;
  job_t   watch_job;
  cycle_t watch_time;
  logic   watch_compare;
  job_t   watch_compare_job;
  cycle_t watch_compare_time;
  cycle_t watch_elapsed;

`ifndef FORMAL_PROBES
  assign watch_index        = u_job_table.watch_index_r;
  assign watch_check        = u_job_table.watch_check_r;
  assign watch_job          = u_job_table.watch_job_r;
  assign watch_time         = u_job_table.watch_time_r;
  assign watch_compare      = u_job_table.watch_compare_r;
  assign watch_compare_job  = u_job_table.watch_compare_job_r;
  assign watch_compare_time = u_job_table.watch_compare_time_r;
  assign watch_elapsed      = u_job_table.watch_elapsed_r;
`endif

  // reset in the first cycle only, cycle count from it
  logic reset_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_done_r <= 1'b1;
  end

  assign rst_n = reset_done_r;

  logic [1:0] settle_r;
  logic settled_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cycle_r  <= '0;
      settle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
      if (settle_r != 2'd3) begin
        settle_r <= settle_r + 1'b1;
      end
    end
  end

  assign settled_r = settle_r == 2'd3;

  // admission into a free slot, release of stopped jobs only, counts and
  // completions only in the phases that the scheduler gives them
  always_comb begin
    admit  = i_admit && !valid[i_admit_slot];
    retire = i_retire;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (valid[job] && record[job] == i_retire_record && phase[job] != PHASE_STOPPED) begin
        retire = 1'b0;
      end
      final_count[job] = i_finish[job] ? num_cw[job] : '0;
      closed[job] = i_drained[job];
      pushed[job] = i_pushed[job] && phase[job] == PHASE_DONE;
    end
  end

  // tracked slot, its age since admission while its outcome is open
  job_t tracked_r;
  age_t age_r;
  logic tracked_open;
  logic [4:0] since_scan;
  logic abort_seen_r;

  assign tracked_open = valid[tracked_r] &&
      (phase[tracked_r] == PHASE_WAIT || phase[tracked_r] == PHASE_RUN);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tracked_r <= i_tracked;
      age_r <= '0;
      abort_seen_r <= 1'b0;
    end else begin
      abort_seen_r <= tracked_open && i_abort_hit[tracked_r];
      if (admit && i_admit_slot == tracked_r) begin
        age_r <= age_t'(1);
      end else if (age_r != '1) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // properties, in the form the proof takes
  always_comb begin
    if (rst_n) begin
      assert (!(tracked_open && age_r > age_t'(BOUND)));
      assert (!(abort_seen_r && phase[tracked_r] != PHASE_DRAIN));
    end
  end

  // strengthening invariants
  assign since_scan = 5'(watch_index - tracked_r);

  always_comb begin
    if (rst_n) begin
      assert (!tracked_open || cycle_r - job_time[tracked_r] == cycle_t'(age_r));
      assert (!tracked_open || age_r < age_t'(LIMIT) + (since_scan >= 5'd3 ?
          age_t'(since_scan) - age_t'(1) : age_t'(since_scan) + age_t'(31)));
      assert (!settled_r || watch_job == watch_index - job_t'(1));
      assert (!settled_r || watch_compare_job == watch_index - job_t'(2));
    end
  end

`ifndef FORMAL_PROBES
  // the same properties as sequences
  assert property (@(posedge i_clk) disable iff (!rst_n)
      tracked_open && age_r == age_t'(BOUND) |=> !tracked_open ||
      $past(
      admit && i_admit_slot == tracked_r
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      tracked_open && i_abort_hit[tracked_r] |=> phase[tracked_r] == PHASE_DRAIN);
`endif

  cover property (@(posedge i_clk) disable iff (!rst_n) tracked_open && age_r == age_t'(BOUND));

endmodule
