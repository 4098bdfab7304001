module bnc_scheduler_fv
  import bnc_pkg::*;
#(
    parameter int USERS = 2,
    parameter int QUOTA_FREE_W = 2,
    parameter int LIMIT = 8,
    parameter int DECODE_WAIT = 4,
    parameter int RESULT_WAIT = 4,
    parameter int WRITE_WAIT = 4,
    parameter int ACCEPT_WAIT = 4,
    parameter int BOUND = 100,
    parameter int MAX_JOBS = 2,
    parameter int MAX_FRAMES = 4,
    parameter int TAG_W = 2,
    parameter int CODEWORDS = 4,
    parameter int MAX_PASS_LIMIT = 3,
    parameter int E_LEN = 512,
    parameter int PASS_WAIT = 3,
    parameter int DETECT_WAIT = 3,
    parameter int PUBLISH_WAIT = 3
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
    input logic [15:0] i_tracked_tag,
    input logic [USERS-1:0] i_user_enable,
    input logic [USERS-1:0][QUOTA_FREE_W-1:0] i_quota,
    input logic i_pass_ready,
    input logic i_pass_done,
    input logic i_extra_dropped,
    input logic i_result_extrinsic,
    input logic i_publish
);

  localparam int WAIT_W = 8;
  localparam int AGE_W = $clog2(BOUND + 2);
  localparam int PENDING_W = 3;
  localparam int SLOTS = 2;
  localparam int INDEX_W = $clog2(CODEWORDS);

  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [INDEX_W-1:0] index_t;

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

  user_cfg_t [NUM_USERS-1:0] users;
  logic publish_valid;
  publish_t publish;
  logic pass_ready;
  logic pass_done_valid;
  pass_cmd_t pass_done;

  bnc_scheduler #(
      .CODEWORDS(CODEWORDS)
  ) u_scheduler (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_cycle           (cycle),
      .i_watchdog_limit  (cycle_t'(LIMIT)),
      .i_latency_budget  (cycle_t'(0)),
      .i_users           (users),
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
      .i_publish_valid   (publish_valid),
      .i_publish         (publish),
      .o_cw_soft         (cw_soft),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (pass_ready),
      .o_pass            (pass),
      .i_pass_done_valid (pass_done_valid),
      .i_pass_done       (pass_done),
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

  // tracked tag, user enables and quotas, arbitrary values taken in reset
  logic [15:0] tracked_r;
  logic [USERS-1:0] enable_r;
  logic [USERS-1:0][QUOTA_FREE_W-1:0] quota_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tracked_r <= 16'(i_tracked_tag[TAG_W-1:0]);
      enable_r  <= i_user_enable;
      quota_r   <= i_quota;
    end
  end

  always_comb begin
    users = '0;
    for (int user = 0; user < USERS; user++) begin
      users[user].enable = enable_r[user];
      users[user].quota  = QUOTA_W'(quota_r[user]);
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
  logic [SYMBOL_W-1:0] cut_count;
  logic start;
  logic cut;
  logic chan;
  logic sweep;

  assign start = i_start && !active_r && next_frame_r < frame_id_t'(MAX_FRAMES);
  assign cut   = i_cut && !start && active_r && !cut_done_r;
  assign chan  = i_chan && active_r && !chan_done_r && !(cut && cut_count == '0);
  assign sweep = i_sweep && active_r && chan_done_r && !lost_r && swept_r < expected_r;

  // The cut counts the pilot. A frame with a channel report had its pilot
  // queued, and one with a sweep report its data symbol as well.
  always_comb begin
    cut_count = i_cut_symbols;
    if (chan_done_r && cut_count <= swept_r) begin
      cut_count = swept_r + 1'b1;
    end
  end

  always_comb begin
    event_in = '0;
    event_in.valid = start || cut;
    event_in.kind = start ? EVENT_FRAME_START : EVENT_FRAME_CUT;
    event_in.cfg.frame_id = start ? next_frame_r : active_frame_r;
    event_in.cfg.fft_size = FFT_512;
    event_in.cfg.num_symbols = SYMBOL_W'(1);
    event_in.symbol = cut_count;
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
      // nothing queued, so no channel report will come
      if (cut) begin
        cut_done_r <= 1'b1;
        if (cut_count == '0) begin
          expected_r <= '0;
          chan_done_r <= 1'b1;
          lost_r <= 1'b1;
        end else begin
          expected_r <= cut_count - 1'b1;
        end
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

  // Only the fields that steer admission, completion and the pass choice are
  // left free, to keep the multipliers behind e_len and the beat counts
  // constant. Tags are narrowed to TAG_W bits, so that aborts meet the tracked
  // tag often, and users to the first USERS.
  always_comb begin
    job = '0;
    job.desc.tag = 16'(i_job.desc.tag[TAG_W-1:0]);
    job.desc.frame_id = i_job.desc.frame_id;
    job.desc.num_cw = i_job.desc.num_cw;
    job.desc.user = user_t'(i_job.desc.user[$clog2(USERS)-1:0]);
    job.desc.pass_weight = i_job.desc.pass_weight;
    job.desc.max_passes = i_job.desc.max_passes;
    job.desc.e_len = E_W'(E_LEN);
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

  // a pass's own report goes first, and a first-pass report waits behind it
  logic first_ready;
  logic extra_ready;
  pass_cmd_t detect_cmd_r;

  assign first_ready = rst_n && i_ready && !extra_ready && jobs[i_ready_slot].valid &&
      started_r[i_ready_slot] && !notice_r[i_ready_slot] && !admitted[i_ready_slot] &&
      reported_r[i_ready_slot] != jobs[i_ready_slot].num_cw;
  assign cw_ready_valid = first_ready || extra_ready;

  always_comb begin
    cw_ready = '0;
    if (extra_ready) begin
      cw_ready.job = detect_cmd_r.job;
      cw_ready.cw = detect_cmd_r.cw;
      cw_ready.extra = 1'b1;
      cw_ready.dropped = i_extra_dropped;
    end else begin
      cw_ready.job = job_t'(i_ready_slot);
      cw_ready.cw = (jobs[i_ready_slot].cw_base + CW_W'(reported_r[i_ready_slot])) &
          cw_t'(CODEWORDS - 1);
      cw_ready.dropped = i_ready_dropped;
      cw_ready.partial = i_ready_partial;
    end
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
          if (first_ready && i_ready_slot == 1'(slot)) begin
            reported_r[slot] <= reported_r[slot] + 1'b1;
          end
        end
      end
    end
  end

  // detector, one per-codeword pass at a time, reported done and then to rate recovery
  logic detect_busy_r;
  logic report_due_r;
  logic [WAIT_W-1:0] pass_wait_r;
  logic [WAIT_W-1:0] detect_wait_r;
  logic pass_fire;

  assign pass_ready = rst_n && !detect_busy_r && !report_due_r &&
      (i_pass_ready || pass_wait_r >= WAIT_W'(PASS_WAIT));
  assign pass_fire = pass_valid && pass_ready;
  assign pass_done_valid = detect_busy_r && (i_pass_done || detect_wait_r >= WAIT_W'(DETECT_WAIT));
  assign pass_done = detect_cmd_r;

  // rate recovery reports nothing for a job after its stop notice
  assign extra_ready = report_due_r && !notice_r[detect_cmd_r.job[0]];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      detect_busy_r <= 1'b0;
      report_due_r  <= 1'b0;
      detect_cmd_r  <= '0;
      pass_wait_r   <= '0;
      detect_wait_r <= '0;
    end else begin
      pass_wait_r   <= (pass_valid && !pass_ready) ? pass_wait_r + 1'b1 : '0;
      detect_wait_r <= (detect_busy_r && !pass_done_valid) ? detect_wait_r + 1'b1 : '0;
      if (pass_fire) begin
        detect_busy_r <= 1'b1;
        detect_cmd_r  <= pass;
      end else if (pass_done_valid) begin
        detect_busy_r <= 1'b0;
        report_due_r  <= 1'b1;
      end else if (report_due_r) begin
        report_due_r <= 1'b0;
      end
    end
  end

  // one decoder command outstanding at a time, and its publish report before the next
  logic busy_r;
  job_t busy_job_r;
  cw_t busy_cw_r;
  logic busy_engine_r;
  logic busy_publish_r;
  logic publish_due_r;
  logic [WAIT_W-1:0] decode_wait_r;
  logic [WAIT_W-1:0] result_wait_r;
  logic [WAIT_W-1:0] publish_wait_r;
  logic result_fire;
  logic extrinsic;

  assign decode_ready = !busy_r && !publish_due_r &&
      (i_decode_ready || decode_wait_r >= WAIT_W'(DECODE_WAIT));
  assign result_fire = busy_r && (i_result || result_wait_r >= WAIT_W'(RESULT_WAIT));
  assign extrinsic = i_result_extrinsic && !i_result_dropped;
  assign publish_valid = publish_due_r && (i_publish || publish_wait_r >= WAIT_W'(PUBLISH_WAIT));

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
      result[engine].data_written = !i_result_dropped;
      result[engine].extrinsic_sent = extrinsic;
    end
    publish = '0;
    publish.cw = busy_cw_r;
    publish.job = busy_job_r;
    publish.flipped = busy_publish_r;
    publish.version = !cw_soft[busy_cw_r].version;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r <= 1'b0;
      busy_job_r <= '0;
      busy_cw_r <= '0;
      busy_engine_r <= 1'b0;
      busy_publish_r <= 1'b0;
      publish_due_r <= 1'b0;
      decode_wait_r <= '0;
      result_wait_r <= '0;
      publish_wait_r <= '0;
    end else begin
      decode_wait_r  <= (decode_valid && !decode_ready) ? decode_wait_r + 1'b1 : '0;
      result_wait_r  <= (busy_r && !result_fire) ? result_wait_r + 1'b1 : '0;
      publish_wait_r <= (publish_due_r && !publish_valid) ? publish_wait_r + 1'b1 : '0;
      if (decode_valid && decode_ready) begin
        busy_r <= 1'b1;
        busy_job_r <= decode.job;
        busy_cw_r <= decode.cw;
        busy_engine_r <= decode.engine;
        busy_publish_r <= decode.publish;
      end else if (result_fire) begin
        busy_r <= 1'b0;
        publish_due_r <= extrinsic;
      end else if (publish_valid) begin
        publish_due_r <= 1'b0;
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

  // per-codeword record of what the environment has seen
  logic [CODEWORDS-1:0] in_flight_r;
  logic [CODEWORDS-1:0] published_r;
  logic [CODEWORDS-1:0] crc_r;
  logic [CODEWORDS-1:0] retry_r;
  logic [CODEWORDS-1:0] granted_r;
  logic [CODEWORDS-1:0] first_wait_r;
  logic [CODEWORDS-1:0] extra_wait_r;
  logic [CODEWORDS-1:0][3:0] last_pass_r;
  logic [CODEWORDS-1:0][3:0] extra_pass_r;
  logic [SLOTS-1:0][3:0] max_passes_r;
  logic [3:0] offer_max_r;
  logic pass_offer_r;
  logic pass_first_offer;
  index_t pass_index;
  index_t decode_index;
  index_t ready_index;
  index_t result_index;

  assign pass_first_offer = pass_valid && !pass_offer_r;
  assign pass_index = index_t'(pass.cw);
  assign decode_index = index_t'(decode.cw);
  assign ready_index = index_t'(cw_ready.cw);
  assign result_index = index_t'(busy_cw_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_flight_r <= '0;
      published_r <= '0;
      crc_r <= '0;
      retry_r <= '0;
      granted_r <= '0;
      first_wait_r <= '0;
      extra_wait_r <= '0;
      last_pass_r <= '0;
      extra_pass_r <= '0;
      max_passes_r <= '0;
      offer_max_r <= '0;
      pass_offer_r <= 1'b0;
    end else begin
      pass_offer_r <= pass_valid && !pass_ready;
      if (offer_fire && !immediate) begin
        offer_max_r <= job.desc.max_passes;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (admitted[slot]) begin
          max_passes_r[slot] <= offer_max_r;
        end
      end
      if (first_ready) begin
        in_flight_r[ready_index] <= !cw_ready.dropped;
        first_wait_r[ready_index] <= !cw_ready.dropped;
        retry_r[ready_index] <= cw_ready.dropped;
        published_r[ready_index] <= 1'b0;
        crc_r[ready_index] <= 1'b0;
        granted_r[ready_index] <= 1'b0;
        extra_wait_r[ready_index] <= 1'b0;
        last_pass_r[ready_index] <= '0;
      end
      if (extra_ready) begin
        granted_r[ready_index] <= 1'b0;
        extra_wait_r[ready_index] <= !cw_ready.dropped;
        extra_pass_r[ready_index] <= detect_cmd_r.pass;
        // a retry whose LLRs are dropped again waits for another retry
        if (cw_ready.dropped) begin
          in_flight_r[ready_index] <= 1'b0;
          retry_r[ready_index] <= detect_cmd_r.pass == '0;
        end
      end
      if (pass_fire) begin
        in_flight_r[pass_index] <= 1'b1;
        published_r[pass_index] <= 1'b0;
        retry_r[pass_index] <= 1'b0;
        granted_r[pass_index] <= 1'b1;
        last_pass_r[pass_index] <= pass.pass;
      end
      if (decode_valid && decode_ready) begin
        first_wait_r[decode_index] <= 1'b0;
        extra_wait_r[decode_index] <= 1'b0;
      end
      if (result_fire) begin
        if (i_result_crc_ok && !i_result_dropped) begin
          crc_r[result_index] <= 1'b1;
        end
        if (!extrinsic) begin
          in_flight_r[result_index] <= 1'b0;
        end
      end
      if (publish_valid) begin
        in_flight_r[result_index] <= 1'b0;
        published_r[result_index] <= publish.flipped;
      end
    end
  end

  // tracked job's slot, found the cycle after its admission
  logic tracked_admit_r;
  logic tracked_slot_r;
  logic tracked_in_slot_r;
  logic [SLOTS-1:0] stopped_prev_r;
  logic tracked_formed;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tracked_admit_r <= 1'b0;
      tracked_slot_r <= 1'b0;
      tracked_in_slot_r <= 1'b0;
      stopped_prev_r <= '0;
    end else begin
      tracked_admit_r <= tracked_offer && !immediate;
      stopped_prev_r  <= {jobs[1].stopped, jobs[0].stopped};
      if (!jobs[tracked_slot_r].valid) begin
        tracked_in_slot_r <= 1'b0;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (tracked_admit_r && admitted[slot]) begin
          tracked_slot_r <= 1'(slot);
          tracked_in_slot_r <= 1'b1;
        end
      end
    end
  end

  // The completion is loaded into the output register in the cycle the job
  // stops, while the slot still holds the job.
  assign tracked_formed = tracked_in_slot_r && jobs[tracked_slot_r].stopped &&
      !stopped_prev_r[tracked_slot_r] && compl_valid && compl.tag == tracked_r;

  // codewords of the tracked job with a pass reported or granted and not yet decoded
  logic tracked_open;

  always_comb begin
    tracked_open = 1'b0;
    for (int cw = 0; cw < CODEWORDS; cw++) begin
      if (NUM_CW_JOB_W'(index_t'(index_t'(cw) - index_t'(jobs[tracked_slot_r].cw_base))) <
          jobs[tracked_slot_r].num_cw &&
          (first_wait_r[cw] || extra_wait_r[cw] || granted_r[cw])) begin
        tracked_open = 1'b1;
      end
    end
  end

  // environment rules
  assume property (@(posedge i_clk) disable iff (!rst_n)
      i_job_valid && !job_ready |=> !i_job_valid || $stable(i_job));

  assume property (@(posedge i_clk) disable iff (!rst_n)
      !(i_job_valid && job.desc.tag == tracked_r && admitted_r));

  assume property (@(posedge i_clk) disable iff (!rst_n)
      !(i_job_valid && !immediate) || (i_job.desc.frame_id == next_frame_r &&
      (i_job.desc.num_cw == NUM_CW_JOB_W'(1) || i_job.desc.num_cw == NUM_CW_JOB_W'(2)) &&
      i_job.desc.max_passes <= 4'(MAX_PASS_LIMIT) && valid_count < MAX_JOBS));

  assume property (@(posedge i_clk) disable iff (!rst_n) !cut || i_cut_symbols <= SYMBOL_W'(2));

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
      !decode_valid || NUM_CW_JOB_W'(index_t'(decode.cw - jobs[decode.job].cw_base)) <
      jobs[decode.job].num_cw);
`endif

`ifndef NO_DECODE
  // a codeword index belongs to one valid job at a time
  logic shared_index;

  always_comb begin
    shared_index = 1'b0;
    for (int cw = 0; cw < CODEWORDS; cw++) begin
      if (jobs[0].valid && jobs[1].valid &&
          NUM_CW_JOB_W'(index_t'(index_t'(cw) - index_t'(jobs[0].cw_base))) < jobs[0].num_cw &&
          NUM_CW_JOB_W'(index_t'(index_t'(cw) - index_t'(jobs[1].cw_base))) < jobs[1].num_cw) begin
        shared_index = 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!rst_n) !shared_index);
`endif

`ifndef NO_PASS
  // a per-codeword pass only for a live job's own codeword
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !pass_valid || (jobs[pass.job].valid && !jobs[pass.job].stopped &&
      NUM_CW_JOB_W'(index_t'(pass.cw - jobs[pass.job].cw_base)) < jobs[pass.job].num_cw));

  // never a second pass of a codeword while one is in flight
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !pass_first_offer || !in_flight_r[pass_index]);

  // a retry follows a dropped first pass, and an extra pass the published pass before it
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !pass_first_offer || (pass.pass == '0 ? retry_r[pass_index] :
      pass.pass == last_pass_r[pass_index] + 1'b1 && published_r[pass_index] &&
      !crc_r[pass_index] && pass.pass < max_passes_r[pass.job[0]]));

  // every decode command answers exactly one report
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(decode_valid && decode_ready) || (decode.pass == '0 && first_wait_r[decode_index]) ||
      (extra_wait_r[decode_index] && extra_pass_r[decode_index] == decode.pass));

  // a job that completes normally leaves no reported or granted pass undecoded
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(tracked_formed && compl.status != STATUS_ABORT &&
      compl.status != STATUS_WATCHDOG && compl.status != STATUS_INPUT_ERROR) || !tracked_open);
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

`ifdef COVER_PASS
  cover property (@(posedge i_clk) disable iff (!rst_n) pass_fire && pass.pass == '0);

  cover property (@(posedge i_clk) disable iff (!rst_n) tracked_formed);

`endif

`ifdef COVER_EXTRA
  cover property (@(posedge i_clk) disable iff (!rst_n) pass_fire && pass.pass != '0);
`endif

endmodule
