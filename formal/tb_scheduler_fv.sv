module tb_scheduler_fv;
  import bnc_pkg::*;

  localparam int CYCLES = 4000;

  logic clk = 1'b0;
  logic job_valid;
  logic job_taken;
  host_job_t job;
  logic abort_valid;
  logic [15:0] abort_tag;
  logic start;
  logic cut;
  logic [SYMBOL_W-1:0] cut_symbols;
  logic chan;
  logic chan_lost;
  logic sweep;
  logic ready;
  logic ready_slot;
  logic ready_dropped;
  logic ready_partial;
  logic decode_ready;
  logic result;
  logic result_crc_ok;
  logic result_dropped;
  logic result_harq;
  logic done;
  logic done_slot;
  logic done_harq;
  logic done_error;
  logic done_window;
  logic compl_ready;
  logic [15:0] tracked_tag;
  logic [1:0] user_enable;
  logic [1:0][1:0] quota;
  logic pass_ready;
  logic pass_done;
  logic extra_dropped;
  logic result_extrinsic;
  logic publish;
  int seed;
  int extra_passes;
  int retries;
  int formed;
  int completions;
  int statuses[status_e];

  bnc_scheduler_fv #(
      .MAX_FRAMES(200),
      .LIMIT     (48)
  ) u_fv (
      .i_clk             (clk),
      .i_job_valid       (job_valid),
      .i_job             (job),
      .i_abort_valid     (abort_valid),
      .i_abort_tag       (abort_tag),
      .i_start           (start),
      .i_cut             (cut),
      .i_cut_symbols     (cut_symbols),
      .i_chan            (chan),
      .i_chan_lost       (chan_lost),
      .i_sweep           (sweep),
      .i_ready           (ready),
      .i_ready_slot      (ready_slot),
      .i_ready_dropped   (ready_dropped),
      .i_ready_partial   (ready_partial),
      .i_decode_ready    (decode_ready),
      .i_result          (result),
      .i_result_crc_ok   (result_crc_ok),
      .i_result_dropped  (result_dropped),
      .i_result_harq     (result_harq),
      .i_done            (done),
      .i_done_slot       (done_slot),
      .i_done_harq       (done_harq),
      .i_done_error      (done_error),
      .i_done_window     (done_window),
      .i_compl_ready     (compl_ready),
      .i_tracked_tag     (tracked_tag),
      .i_user_enable     (user_enable),
      .i_quota           (quota),
      .i_pass_ready      (pass_ready),
      .i_pass_done       (pass_done),
      .i_extra_dropped   (extra_dropped),
      .i_result_extrinsic(result_extrinsic),
      .i_publish         (publish)
  );

  always #1 clk = !clk;

  function automatic logic chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // random inputs that keep to the wrapper's assumptions
  task automatic drive();
    bit waiting;
    waiting = job_valid && !job_taken;

    // an offer that was not taken is kept as it is or withdrawn
    if (waiting && chance(90) &&
        !(job.desc.tag == u_fv.tracked_r && u_fv.admitted_r) &&
        (job.late || job.reason != INVALID_NONE ||
         (job.desc.frame_id == u_fv.next_frame_r && u_fv.valid_count < 2))) begin
      job_valid = 1'b1;
    end else begin
      job = '0;
      job.desc.tag = 16'($urandom % 4);
      job.late = chance(5);
      job.reason = chance(5) ? INVALID_RANGES : INVALID_NONE;
      job.desc.frame_id = u_fv.next_frame_r;
      job.desc.num_cw = chance(50) ? 9'd1 : 9'd2;
      job.desc.user = user_t'($urandom % 2);
      job.desc.pass_weight = chance(20) ? 4'd0 : 4'($urandom % 16);
      job.desc.max_passes = 4'($urandom % 4);
      job_valid = chance(30);
      if (job.desc.tag == u_fv.tracked_r && u_fv.admitted_r) begin
        job.desc.tag = u_fv.tracked_r ^ 16'd1;
      end
      if (waiting || (!job.late && job.reason == INVALID_NONE && u_fv.valid_count >= 2)) begin
        job_valid = 1'b0;
      end
    end

    abort_valid = chance(2);
    abort_tag = 16'($urandom % 4);
    start = chance(10);
    cut = chance(2);
    cut_symbols = SYMBOL_W'($urandom % 3);
    chan = chance(20);
    chan_lost = chance(10);
    sweep = chance(20);
    ready = chance(40);
    ready_slot = 1'($urandom);
    ready_dropped = chance(10);
    ready_partial = chance(10);
    decode_ready = chance(50);
    result = chance(40);
    result_crc_ok = chance(80);
    result_dropped = chance(10);
    result_harq = chance(50);
    done = chance(40);
    done_slot = 1'($urandom);
    done_harq = chance(50);
    done_error = chance(5);
    done_window = chance(5);
    compl_ready = chance(50);
    pass_ready = chance(50);
    pass_done = chance(40);
    extra_dropped = chance(10);
    result_extrinsic = chance(90);
    publish = chance(40);
  endtask

  always @(posedge clk) begin
    job_taken <= job_valid && u_fv.job_ready;
    if (u_fv.tracked_compl) begin
      completions <= completions + 1;
    end
    if (u_fv.tracked_formed) formed <= formed + 1;
    if (u_fv.pass_fire) begin
      if (u_fv.pass.pass == '0) retries <= retries + 1;
      else extra_passes <= extra_passes + 1;
    end
    if (u_fv.compl_fire) begin
      statuses[u_fv.compl.status] = statuses[u_fv.compl.status] + 1;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    completions = 0;
    extra_passes = 0;
    retries = 0;
    formed = 0;
    tracked_tag = 16'($urandom % 4);
    user_enable = 2'($urandom % 4) | 2'b01;
    quota = 4'($urandom);
    drive();
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
    end
    if (completions > 1) begin
      $fatal(1, "tracked job completed %0d times", completions);
    end
    $display("tracked tag %0d admitted %0d completions %0d", u_fv.tracked_r, u_fv.admitted_r,
             completions);
    foreach (statuses[status]) $display("%s %0d", status.name(), statuses[status]);
    $display("extra passes %0d retries %0d, tracked completion formed %0d", extra_passes, retries,
             formed);
    $display("TEST PASSED");
    $finish;
  end

endmodule
