module bnc_job_account_fv
  import bnc_pkg::*;
  import bnc_control_pkg::*;
#(
    parameter int ACCEPT_WAIT = 4,
    parameter int BOUND = ACCEPT_WAIT + 1
) (
    input logic                i_clk,
    input logic                i_immediate,
    input logic                i_admit,
    input job_t                i_admit_slot,
    input logic [NUM_JOBS-1:0] i_finish,
    input logic [NUM_JOBS-1:0] i_release,
    input logic                i_compl_ready,
    input job_t                i_tracked
);

  localparam int WAIT_W = 8;

  logic rst_n;
  phase_e [NUM_JOBS-1:0] phase;
  logic [NUM_JOBS-1:0] pushed;
  logic immediate_valid;
  logic compl_valid;
  logic compl_ready;
  completion_t compl;
  logic admit;
  logic [NUM_JOBS-1:0] valid_r;
  logic [NUM_JOBS-1:0] done_r;
  logic [NUM_JOBS-1:0] stopped_r;

  bnc_job_account u_job_account (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_cycle             ('0),
      .i_immediate_load    (i_immediate && !immediate_valid),
      .i_job               ('0),
      .i_admit             (admit),
      .i_admit_slot        (i_admit_slot),
      .i_valid             (valid_r),
      .i_phase             (phase),
      .i_end_kind          ('{default: END_NONE}),
      .i_record            ('0),
      .i_tag               ('0),
      .i_user              ('0),
      .i_frame             ('0),
      .i_cw_base           ('0),
      .i_num_cw            ('0),
      .i_time              ('0),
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
      .i_slot_drop_add     ('0),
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
      .i_compl_ready       (compl_ready),
      .o_compl             (compl)
  );

  // reset in the first cycle only
  logic reset_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_done_r <= 1'b1;
  end

  assign rst_n = reset_done_r;

  // Slots go through the job table's phases: admitted into a free slot, done,
  // stopped when the completion is loaded, and released.

  assign admit = i_admit && !valid_r[i_admit_slot];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      valid_r <= '0;
      done_r <= '0;
      stopped_r <= '0;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (admit && i_admit_slot == job_t'(job)) begin
          valid_r[job] <= 1'b1;
          done_r[job] <= 1'b0;
          stopped_r[job] <= 1'b0;
        end else if (pushed[job]) begin
          done_r[job] <= 1'b0;
          stopped_r[job] <= 1'b1;
        end else if (valid_r[job] && !stopped_r[job] && i_finish[job]) begin
          done_r[job] <= 1'b1;
        end else if (stopped_r[job] && i_release[job]) begin
          valid_r[job] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      phase[job] = done_r[job] ? PHASE_DONE : stopped_r[job] ? PHASE_STOPPED : PHASE_RUN;
    end
  end

  // The host takes the output register within ACCEPT_WAIT cycles, which
  // holds while software keeps the completion ring from filling.
  logic [WAIT_W-1:0] accept_wait_r;

  assign compl_ready = i_compl_ready || accept_wait_r >= WAIT_W'(ACCEPT_WAIT);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      accept_wait_r <= '0;
    end else begin
      accept_wait_r <= (compl_valid && !compl_ready) ? accept_wait_r + 1'b1 : '0;
    end
  end

  // tracked slot, done with no done slot below it
  job_t tracked_r;
  logic [NUM_JOBS-1:0] done;
  logic first;
  logic lower_done;
  logic [WAIT_W-1:0] waited_r;

  assign done = valid_r & done_r;

  always_comb begin
    lower_done = 1'b0;
    first = 1'b1;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (done[job] && job_t'(job) < tracked_r) begin
        first = 1'b0;
      end
    end
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (pushed[job]) begin
        for (int lower = 0; lower < job; lower++) begin
          if (done[lower]) begin
            lower_done = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tracked_r <= i_tracked;
      waited_r  <= '0;
    end else begin
      waited_r <= (done[tracked_r] && first && !pushed[tracked_r]) ? waited_r + 1'b1 : '0;
    end
  end

  // properties, in the form the proof takes
  always_comb begin
    if (rst_n) begin
      assert (!(done[tracked_r] && first && !pushed[tracked_r] && waited_r >= WAIT_W'(BOUND)));
      assert (!lower_done);
      assert ((pushed & ~done) == '0);
      assert (!(pushed != '0 && (pushed & (pushed - 1'b1)) != '0));
      assert (!(immediate_valid && done != '0 && compl_valid && compl_ready && pushed == '0));
    end
  end

  // strengthening invariants
  always_comb begin
    if (rst_n) begin
      assert (accept_wait_r <= WAIT_W'(ACCEPT_WAIT));
      assert (accept_wait_r == '0 || compl_valid);
    end
  end

`ifndef FORMAL_PROBES
  // the same properties as sequences
  assert property (@(posedge i_clk) disable iff (!rst_n)
      done[tracked_r] && first && !pushed[tracked_r] && waited_r == WAIT_W'(BOUND - 1) |=>
      !(done[tracked_r] && first) || pushed[tracked_r]);

  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(
      pushed
  ) && (pushed & ~done) == '0);
`endif

  cover property (@(posedge i_clk) disable iff (!rst_n)
      pushed[tracked_r] && waited_r == WAIT_W'(BOUND - 1));

endmodule
