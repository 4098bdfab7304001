module bnc_scheduler_fv
  import bnc_pkg::*;
#(
    parameter int LIMIT = 8,
    parameter int DECODE_WAIT = 4,
    parameter int RESULT_WAIT = 4,
    parameter int WRITE_WAIT = 4,
    parameter int ACCEPT_WAIT = 4,
    parameter int BOUND = 100,
    parameter int MAX_JOBS = 2,
    parameter int MAX_FRAMES = 4,
    parameter int TAG_W = 2
) (
    input logic i_clk,
    input logic i_job_valid,
    input host_job_t i_job,
    input logic i_abort_valid,
    input logic [15:0] i_abort_tag,
    input logic i_start,
    input logic i_cut,
    input logic [SYMBOL_W-1:0] i_cut_symbols,
    input logic i_chan,
    input logic i_chan_lost,
    input logic i_sweep,
    input logic i_ready,
    input logic i_ready_slot,
    input logic i_ready_dropped,
    input logic i_ready_partial,
    input logic i_decode_ready,
    input logic i_result,
    input logic i_result_crc_ok,
    input logic i_result_dropped,
    input logic i_result_harq,
    input logic i_done,
    input logic i_done_slot,
    input logic i_done_harq,
    input logic i_done_error,
    input logic i_done_window,
    input logic i_compl_ready,
    input logic [15:0] i_tracked_tag
);

  localparam int WAIT_W = 8;
  localparam int AGE_W = $clog2(BOUND + 2);
  localparam int PENDING_W = 3;
  localparam int SLOTS = 2;

  typedef logic [PENDING_W-1:0] pending_t;

  // scheduler ports
  logic rst_n;
  host_job_t job;
  cycle_t cycle;
  logic job_ready;
  logic abort_miss;
  frame_event_t event_in;
  chan_frame_t chan_frame;
  logic weight_release;
  logic sweep_done_valid;
  sweep_done_t sweep_done;
  job_alloc_t [NUM_JOBS-1:0] jobs;
  logic cw_ready_valid;
  cw_ready_t cw_ready;
  logic decode_valid;
  logic decode_ready;
  decode_cmd_t decode;
  logic [NUM_ENGINES-1:0] result_valid;
  logic [NUM_ENGINES-1:0] result_ready;
  decode_result_t [NUM_ENGINES-1:0] result;
  logic dma_done_valid;
  dma_done_t dma_done;
  cw_soft_t [NUM_CW-1:0] cw_soft;
  logic pass_valid;
  pass_cmd_t pass;
  logic abort_job_valid;
  job_t abort_job;
  logic compl_valid;
  logic compl_ready;
  completion_t compl;

  bnc_scheduler u_scheduler (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_cycle           (cycle),
      .i_watchdog_limit  (cycle_t'(LIMIT)),
      .i_latency_budget  (cycle_t'(0)),
      .i_users           ('0),
      .i_job_valid       (i_job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .i_abort_valid     (i_abort_valid),
      .i_abort_tag       (16'(i_abort_tag[TAG_W-1:0])),
      .o_abort_miss      (abort_miss),
      .i_event           (event_in),
      .i_chan_frame      (chan_frame),
      .i_weight_progress ('0),
      .o_weight_release  (weight_release),
      .i_sweep_done_valid(sweep_done_valid),
      .i_sweep_done      (sweep_done),
      .o_jobs            (jobs),
      .i_cw_ready_valid  (cw_ready_valid),
      .i_cw_ready        (cw_ready),
      .o_decode_valid    (decode_valid),
      .i_decode_ready    (decode_ready),
      .o_decode          (decode),
      .i_result_valid    (result_valid),
      .o_result_ready    (result_ready),
      .i_result          (result),
      .i_dma_done_valid  (dma_done_valid),
      .i_dma_done        (dma_done),
      .i_publish_valid   (1'b0),
      .i_publish         ('0),
      .o_cw_soft         (cw_soft),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (1'b0),
      .o_pass            (pass),
      .i_pass_done_valid (1'b0),
      .i_pass_done       ('0),
      .o_abort_job_valid (abort_job_valid),
      .o_abort_job       (abort_job),
      .o_compl_valid     (compl_valid),
      .i_compl_ready     (compl_ready),
      .o_compl           (compl)
  );

  // reset in the first cycle only
  logic reset_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_done_r <= 1'b1;
  end

  assign rst_n = reset_done_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // tracked tag, an arbitrary value taken in reset
  logic [15:0] tracked_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tracked_r <= 16'(i_tracked_tag[TAG_W-1:0]);
    end
  end

  // frames, started in identifier order with one symbol each
  frame_id_t next_frame_r;
  frame_id_t active_frame_r;
  logic active_r;
  logic chan_done_r;
  logic lost_r;
  logic cut_done_r;
  logic [SYMBOL_W-1:0] expected_r;
  logic [SYMBOL_W-1:0] swept_r;
  logic start;
  logic cut;
  logic chan;
  logic sweep;

  assign start = i_start && !active_r && next_frame_r < frame_id_t'(MAX_FRAMES);
  assign cut   = i_cut && !start && active_r && !cut_done_r;
  assign chan  = i_chan && active_r && !chan_done_r;
  assign sweep = i_sweep && active_r && chan_done_r && !lost_r && swept_r < expected_r;

  always_comb begin
    event_in = '0;
    event_in.valid = start || cut;
    event_in.kind = start ? EVENT_FRAME_START : EVENT_FRAME_CUT;
    event_in.cfg.frame_id = start ? next_frame_r : active_frame_r;
    event_in.cfg.fft_size = FFT_512;
    event_in.cfg.num_symbols = SYMBOL_W'(1);
    event_in.symbol = i_cut_symbols;
    chan_frame = '0;
    chan_frame.valid = chan;
    chan_frame.cfg.frame_id = active_frame_r;
    chan_frame.lost = i_chan_lost;
    sweep_done_valid = sweep;
    sweep_done = '0;
    sweep_done.frame_id = active_frame_r;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      next_frame_r <= '0;
      active_frame_r <= '0;
      active_r <= 1'b0;
      chan_done_r <= 1'b0;
      lost_r <= 1'b0;
      cut_done_r <= 1'b0;
      expected_r <= '0;
      swept_r <= '0;
    end else if (start) begin
      next_frame_r <= next_frame_r + 1'b1;
      active_frame_r <= next_frame_r;
      active_r <= 1'b1;
      chan_done_r <= 1'b0;
      lost_r <= 1'b0;
      cut_done_r <= 1'b0;
      expected_r <= SYMBOL_W'(1);
      swept_r <= '0;
    end else begin
      if (cut) begin
        cut_done_r <= 1'b1;
        expected_r <= i_cut_symbols;
      end
      if (chan) begin
        chan_done_r <= 1'b1;
        lost_r <= i_chan_lost;
      end
      if (sweep) begin
        swept_r <= swept_r + 1'b1;
      end
      if (chan_done_r && (lost_r || swept_r >= expected_r)) begin
        active_r <= 1'b0;
      end
    end
  end

  // Only the fields that steer admission and completion are left free, to keep
  // the multipliers behind e_len and the beat counts constant. Tags are
  // narrowed to TAG_W bits, so that aborts meet the tracked tag often.
  always_comb begin
    job = '0;
    job.desc.tag = 16'(i_job.desc.tag[TAG_W-1:0]);
    job.desc.frame_id = i_job.desc.frame_id;
    job.desc.num_cw = i_job.desc.num_cw;
    job.out_beats = 6'd1;
    job.harq_beats = 9'd1;
    job.late = i_job.late;
    job.reason = i_job.reason;
  end

  // job offers
  logic immediate;
  logic offer_fire;
  logic tracked_offer;
  logic [$clog2(NUM_JOBS+1)-1:0] valid_count;

  assign immediate = i_job.late || i_job.reason != INVALID_NONE;
  assign offer_fire = i_job_valid && job_ready;
  assign tracked_offer = offer_fire && job.desc.tag == tracked_r;

  always_comb begin
    valid_count = '0;
    for (int slot = 0; slot < NUM_JOBS; slot++) begin
      valid_count = valid_count + jobs[slot].valid;
    end
  end

  // codeword reports for slots 0 and 1, in index order until the stop notice
  logic [SLOTS-1:0] started_r;
  logic [SLOTS-1:0] notice_r;
  logic [SLOTS-1:0][NUM_CW_JOB_W-1:0] reported_r;
  logic [SLOTS-1:0] valid_prev_r;
  logic [SLOTS-1:0] admitted;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      admitted[slot] = jobs[slot].valid && !valid_prev_r[slot];
    end
  end

  assign cw_ready_valid = rst_n && i_ready && jobs[i_ready_slot].valid && started_r[i_ready_slot] &&
      !notice_r[i_ready_slot] && !admitted[i_ready_slot] &&
      reported_r[i_ready_slot] != jobs[i_ready_slot].num_cw;

  always_comb begin
    cw_ready = '0;
    cw_ready.job = job_t'(i_ready_slot);
    cw_ready.cw = jobs[i_ready_slot].cw_base + CW_W'(reported_r[i_ready_slot]);
    cw_ready.dropped = i_ready_dropped;
    cw_ready.partial = i_ready_partial;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      started_r <= '0;
      notice_r <= '0;
      reported_r <= '0;
      valid_prev_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        valid_prev_r[slot] <= jobs[slot].valid;
        if (admitted[slot]) begin
          started_r[slot]  <= start && jobs[slot].frame_id == next_frame_r;
          notice_r[slot]   <= abort_job_valid && abort_job == job_t'(slot);
          reported_r[slot] <= '0;
        end else begin
          if (start && jobs[slot].valid && jobs[slot].frame_id == next_frame_r) begin
            started_r[slot] <= 1'b1;
          end
          if (abort_job_valid && abort_job == job_t'(slot)) begin
            notice_r[slot] <= 1'b1;
          end
          if (cw_ready_valid && i_ready_slot == 1'(slot)) begin
            reported_r[slot] <= reported_r[slot] + 1'b1;
          end
        end
      end
    end
  end

  // one decoder command outstanding at a time
  logic busy_r;
  job_t busy_job_r;
  cw_t busy_cw_r;
  logic busy_engine_r;
  logic [WAIT_W-1:0] decode_wait_r;
  logic [WAIT_W-1:0] result_wait_r;
  logic result_fire;

  assign decode_ready = !busy_r && (i_decode_ready || decode_wait_r >= WAIT_W'(DECODE_WAIT));
  assign result_fire  = busy_r && (i_result || result_wait_r >= WAIT_W'(RESULT_WAIT));

  always_comb begin
    result_valid = '0;
    result = '0;
    result_valid[busy_engine_r] = result_fire;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      result[engine].job = busy_job_r;
      result[engine].cw = busy_cw_r;
      result[engine].engine = busy_engine_r;
      result[engine].crc_ok = i_result_crc_ok;
      result[engine].dropped = i_result_dropped;
      result[engine].harq_written = i_result_harq && !i_result_dropped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r <= 1'b0;
      busy_job_r <= '0;
      busy_cw_r <= '0;
      busy_engine_r <= 1'b0;
      decode_wait_r <= '0;
      result_wait_r <= '0;
    end else begin
      decode_wait_r <= (decode_valid && !decode_ready) ? decode_wait_r + 1'b1 : '0;
      result_wait_r <= (busy_r && !result_fire) ? result_wait_r + 1'b1 : '0;
      if (decode_valid && decode_ready) begin
        busy_r <= 1'b1;
        busy_job_r <= decode.job;
        busy_cw_r <= decode.cw;
        busy_engine_r <= decode.engine;
      end else if (result_fire) begin
        busy_r <= 1'b0;
      end
    end
  end

  // write responses after the result that announced them
  pending_t [SLOTS-1:0] pending_data_r;
  pending_t [SLOTS-1:0] pending_harq_r;
  logic [WAIT_W-1:0] write_wait_r;
  logic any_pending;
  logic done_slot;
  logic done_harq;

  assign any_pending = pending_data_r != '0 || pending_harq_r != '0;

  always_comb begin
    done_slot = i_done_slot;
    if (pending_data_r[done_slot] == '0 && pending_harq_r[done_slot] == '0) begin
      done_slot = !done_slot;
    end
    done_harq = pending_data_r[done_slot] == '0 || (i_done_harq && pending_harq_r[done_slot] != '0);
  end

  assign dma_done_valid = any_pending && (i_done || write_wait_r >= WAIT_W'(WRITE_WAIT));

  always_comb begin
    dma_done = '0;
    dma_done.job = job_t'(done_slot);
    dma_done.user = jobs[done_slot].user;
    dma_done.is_read = 1'b0;
    dma_done.client = done_harq ? 2'(DMA_WRITER_HARQ) : 2'(DMA_WRITER_ENGINE0);
    dma_done.error = i_done_error;
    dma_done.window = i_done_window;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_data_r <= '0;
      pending_harq_r <= '0;
      write_wait_r   <= '0;
    end else begin
      write_wait_r <= (any_pending && !dma_done_valid) ? write_wait_r + 1'b1 : '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        pending_data_r[slot] <= pending_data_r[slot] +
            pending_t'(result_fire && busy_job_r == job_t'(slot) && !i_result_dropped) -
            pending_t'(dma_done_valid && done_slot == 1'(slot) && !done_harq);
        pending_harq_r[slot] <= pending_harq_r[slot] +
            pending_t'(result_fire && busy_job_r == job_t'(slot) && !i_result_dropped &&
            i_result_harq) -
            pending_t'(dma_done_valid && done_slot == 1'(slot) && done_harq);
      end
    end
  end

  // completion output taken within ACCEPT_WAIT cycles
  logic [WAIT_W-1:0] accept_wait_r;
  logic compl_fire;
  logic tracked_compl;

  assign compl_ready = i_compl_ready || accept_wait_r >= WAIT_W'(ACCEPT_WAIT);
  assign compl_fire = compl_valid && compl_ready;
  assign tracked_compl = compl_fire && compl.tag == tracked_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      accept_wait_r <= '0;
    end else begin
      accept_wait_r <= (compl_valid && !compl_ready) ? accept_wait_r + 1'b1 : '0;
    end
  end

  // tracked job
  logic admitted_r;
  logic completed_r;
  logic [AGE_W-1:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      admitted_r <= 1'b0;
      completed_r <= 1'b0;
      age_r <= '0;
    end else begin
      if (tracked_offer) begin
        admitted_r <= 1'b1;
      end
      if (tracked_compl) begin
        completed_r <= 1'b1;
      end
      if (admitted_r && age_r != '1) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // environment rules
  assume property (@(posedge i_clk) disable iff (!rst_n)
      !(i_job_valid && job.desc.tag == tracked_r && admitted_r));

  assume property (@(posedge i_clk) disable iff (!rst_n)
      !(i_job_valid && !immediate) || (i_job.desc.frame_id == next_frame_r &&
      (i_job.desc.num_cw == NUM_CW_JOB_W'(1) || i_job.desc.num_cw == NUM_CW_JOB_W'(2)) &&
      valid_count < MAX_JOBS));

  assume property (@(posedge i_clk) disable iff (!rst_n) !cut || i_cut_symbols <= SYMBOL_W'(1));

`ifndef NO_UNIQUE
  // exactly one completion, never before admission
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(tracked_compl && (completed_r || !admitted_r)));
`endif

`ifndef NO_BOUND
  // completion within BOUND cycles of admission
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(admitted_r && !completed_r && !tracked_compl && age_r >= AGE_W'(BOUND)));
`endif

`ifndef NO_DECODE
  // decode commands only for live jobs and their own codewords
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !decode_valid || (jobs[decode.job].valid && !jobs[decode.job].stopped));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      !decode_valid ||
      NUM_CW_JOB_W'(decode.cw - jobs[decode.job].cw_base) < jobs[decode.job].num_cw);
`endif

  // reachable outcomes of the tracked job
  cover property (@(posedge i_clk) disable iff (!rst_n) tracked_compl && compl.status == STATUS_OK);

  cover property (@(posedge i_clk) disable iff (!rst_n)
      tracked_compl && compl.status == STATUS_ABORT && compl.passes != '0);

`ifdef COVER_WATCHDOG
  cover property (@(posedge i_clk) disable iff (!rst_n)
      tracked_compl && compl.status == STATUS_WATCHDOG);
`endif

  cover property (@(posedge i_clk) disable iff (!rst_n)
      tracked_compl && compl.status == STATUS_INPUT_ERROR);

  cover property (@(posedge i_clk) disable iff (!rst_n)
      tracked_compl && compl.status == STATUS_LATE);

endmodule
