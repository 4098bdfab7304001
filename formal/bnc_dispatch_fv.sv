module bnc_dispatch_fv
  import bnc_pkg::*;
  import bnc_control_pkg::*;
#(
    parameter int CODEWORDS = 4,
    parameter int DECODE_WAIT = 4,
    parameter int BOUND = DECODE_WAIT + 7,
    parameter int OFFSET_W = 3,
    parameter cycle_t DEADLINE_BASE = 32'hFFFF_FFFC
) (
    input logic                                        i_clk,
    input logic       [NUM_JOBS-1:0]                   i_candidate,
    input logic       [NUM_JOBS-1:0][    OFFSET_W-1:0] i_deadline_offset,
    input logic       [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] i_next,
    input cw_t        [NUM_JOBS-1:0]                   i_cw_base,
    input logic                                        i_admit,
    input job_t                                        i_admit_slot,
    input job_param_t                                  i_admit_param,
    input logic                                        i_mark,
    input cw_t                                         i_mark_cw,
    input logic                                        i_mark_dropped,
    input logic                                        i_queue_push,
    input cw_t                                         i_queue_cw,
    input job_t                                        i_queue_job,
    input logic       [         3:0]                   i_queue_pass,
    input logic       [NUM_JOBS-1:0]                   i_release_due,
    input logic                                        i_decode_ready,
    input logic                                        i_result,
    input logic                                        i_result_engine,
    input job_t                                        i_tracked
);

  localparam int WAIT_W = 8;
  localparam int LOAD_W = 4;

  logic rst_n;
  logic queue_push;
  logic queue_taken;
  job_t queue_taken_job;
  logic [NUM_JOBS-1:0] reserve;
  logic [NUM_JOBS-1:0] skip;
  logic decode_valid;
  logic decode_ready;
  decode_cmd_t decode;
  logic result_take;
  cycle_t [NUM_JOBS-1:0] deadline;

  bnc_dispatch #(
      .CODEWORDS(CODEWORDS)
  ) u_dispatch (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_candidate      (i_candidate),
      .i_deadline       (deadline),
      .i_next           (i_next),
      .i_cw_base        (i_cw_base),
      .i_user           ('0),
      .i_code           ('0),
      .i_modulation     ('{default: MOD_QPSK}),
      .i_admit          (i_admit),
      .i_admit_slot     (i_admit_slot),
      .i_admit_param    (i_admit_param),
      .i_mark           (i_mark),
      .i_mark_cw        (i_mark_cw),
      .i_mark_dropped   (i_mark_dropped),
      .i_queue_push     (queue_push),
      .i_queue_cw       (i_queue_cw),
      .i_queue_job      (i_queue_job),
      .i_queue_pass     (i_queue_pass),
      .i_release_due    (i_release_due),
      .o_queue_taken    (queue_taken),
      .o_queue_taken_job(queue_taken_job),
      .o_reserve        (reserve),
      .o_skip           (skip),
      .o_decode_valid   (decode_valid),
      .i_decode_ready   (decode_ready),
      .o_decode         (decode),
      .i_result_take    (result_take),
      .i_result_engine  (i_result_engine)
  );

  // The proof connects these to the dispatcher's registers after flattening,
  // because the RTL is read apart from this module.
  logic [1:0] state;
  logic decode_valid_reg;
  logic queue_ready;
  logic select_valid;
  job_t select_job;

`ifndef FORMAL_PROBES
  assign select_valid     = u_dispatch.select_valid;
  assign select_job       = u_dispatch.select_job;
  assign state            = u_dispatch.state_r;
  assign decode_valid_reg = u_dispatch.decode_valid_r;
  assign queue_ready      = u_dispatch.queue_ready;
`endif

  // reset in the first cycle only
  logic reset_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_done_r <= 1'b1;
  end

  assign rst_n = reset_done_r;

  // Deadlines lie within 2^OFFSET_W cycles of a base just below the wrap, which
  // keeps every ordering and tie among the candidates and the wrap past zero.
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      deadline[job] = DEADLINE_BASE + cycle_t'(i_deadline_offset[job]);
    end
  end

  // per-codeword passes only while the queue has room
  assign queue_push = i_queue_push && queue_ready;

  // a decoder takes a waiting command within DECODE_WAIT cycles
  logic [WAIT_W-1:0] decode_wait_r;

  assign decode_ready = i_decode_ready || decode_wait_r >= WAIT_W'(DECODE_WAIT);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      decode_wait_r <= '0;
    end else begin
      decode_wait_r <= (decode_valid && !decode_ready) ? decode_wait_r + 1'b1 : '0;
    end
  end

  // results only for commands taken on that engine
  logic [1:0][LOAD_W-1:0] load_r;

  assign result_take = i_result && load_r[i_result_engine] != '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      load_r <= '0;
    end else begin
      for (int engine = 0; engine < 2; engine++) begin
        load_r[engine] <= load_r[engine] +
            LOAD_W'(decode_valid && decode_ready && decode.engine == 1'(engine)) -
            LOAD_W'(result_take && i_result_engine == 1'(engine));
      end
    end
  end

  // The tracked job is preferred when it is a candidate that the earliest
  // deadline rule puts ahead of every other candidate.
  function automatic logic ahead(cycle_t first, cycle_t second, logic first_lower);
    cycle_t difference;
    difference = second - first;
    return difference == '0 ? first_lower : !difference[CYCLE_W-1];
  endfunction

  job_t tracked_r;
  logic preferred;
  logic served;
  logic [WAIT_W-1:0] waited_r;

  always_comb begin
    preferred = i_candidate[tracked_r];
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (job_t'(job) != tracked_r && i_candidate[job] && !ahead(
              deadline[tracked_r], deadline[job], tracked_r < job_t'(job)
          )) begin
        preferred = 1'b0;
      end
    end
  end

  assign served = reserve[tracked_r] || skip[tracked_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tracked_r <= i_tracked;
      waited_r  <= '0;
    end else begin
      waited_r <= (preferred && !served) ? waited_r + 1'b1 : '0;
    end
  end

  // properties, in the form the proof takes
  always_comb begin
    if (rst_n) begin
      assert (!(preferred && !served && waited_r >= WAIT_W'(BOUND)));
    end
  end

  // strengthening invariants
  always_comb begin
    if (rst_n) begin
      assert (decode_valid_reg == (state == 2'd3));
      assert (decode_wait_r <= WAIT_W'(DECODE_WAIT));
      assert (decode_wait_r == '0 || decode_valid);
      assert (!(preferred && waited_r >= WAIT_W'(3)) || (select_valid && select_job == tracked_r));
      assert (state != 2'd1 || waited_r <= WAIT_W'(3));
      assert (state != 2'd2 || waited_r <= WAIT_W'(4));
      assert (state != 2'd3 || waited_r <= WAIT_W'(5) + decode_wait_r);
    end
  end

`ifndef FORMAL_PROBES
  // the same property as a sequence
  assert property (@(posedge i_clk) disable iff (!rst_n)
      preferred && !served && waited_r == WAIT_W'(BOUND - 1) |=> !preferred || served);
`endif

  cover property (@(posedge i_clk) disable iff (!rst_n) served && waited_r == WAIT_W'(BOUND - 1));

endmodule
