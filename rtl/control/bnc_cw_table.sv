module bnc_cw_table
  import bnc_pkg::*;
#(
    parameter int CODEWORDS = NUM_CW
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_admit,
    input  cw_t                                    i_admit_base,
    input  logic           [NUM_CW_JOB_W-1:0]      i_admit_count,
    input  job_t                                   i_admit_job,
    input  user_t                                  i_admit_user,
    input  logic           [    NUM_JOBS-1:0][3:0] i_max_passes,
    input  logic           [    NUM_JOBS-1:0]      i_extra_closed,
    input  logic           [    NUM_JOBS-1:0]      i_retry_closed,
    input  logic                                   i_ready_valid,
    input  cw_ready_t                              i_ready,
    output logic           [             3:0]      o_ready_pass,
    input  logic                                   i_grant_valid,
    input  cw_t                                    i_grant_cw,
    input  logic                                   i_grant_retry,
    output logic           [             3:0]      o_grant_pass,
    input  logic                                   i_result_valid,
    input  decode_result_t                         i_result,
    output logic           [             3:0]      o_result_pass,
    input  logic                                   i_publish_valid,
    input  publish_t                               i_publish,
    input  logic                                   i_close_valid,
    input  job_t                                   i_close_job,
    input  logic                                   i_close_extra,
    input  logic                                   i_close_retry,
    input  logic           [    NUM_JOBS-1:0]      i_stopping,
    output logic           [             1:0]      o_end_valid,
    output job_t           [             1:0]      o_end_job,
    output logic           [             1:0]      o_end_final,
    output cw_soft_t       [   CODEWORDS-1:0]      o_cw_soft,
    output logic           [   CODEWORDS-1:0]      o_wait_extra,
    output logic           [   CODEWORDS-1:0]      o_retry,
    output logic           [   CODEWORDS-1:0]      o_in_flight,
    output user_t          [   CODEWORDS-1:0]      o_user,
    output job_t           [   CODEWORDS-1:0]      o_job
);

  localparam int INDEX_W = $clog2(CODEWORDS);
  localparam int END_RESULT = 0;
  localparam int END_PUBLISH = 1;

  typedef logic [INDEX_W-1:0] index_t;

  soft_state_e [CODEWORDS-1:0] state_r;
  logic [CODEWORDS-1:0] version_r;
  job_t [CODEWORDS-1:0] job_r;
  user_t [CODEWORDS-1:0] user_r;
  logic [CODEWORDS-1:0] in_flight_r;
  logic [CODEWORDS-1:0] result_seen_r;
  logic [CODEWORDS-1:0] publish_seen_r;
  logic [CODEWORDS-1:0] flipped_r;
  logic [CODEWORDS-1:0] crc_r;
  logic [CODEWORDS-1:0][3:0] pass_r;
  logic [CODEWORDS-1:0] wait_extra_r;
  logic [CODEWORDS-1:0] retry_r;

  // pass ends, at most one from a result and one from a publish report
  logic result_end;
  logic publish_end;
  logic result_crc;
  logic result_published;
  logic result_park;
  logic publish_flip;
  logic publish_park;
  job_t result_job;
  job_t publish_job;

  assign result_job = job_r[index_t'(i_result.cw)];
  assign publish_job = job_r[index_t'(i_publish.cw)];

  // A report in the cycle its job stops, or later, is taken as not flipped.
  assign publish_flip = i_publish.flipped && !i_stopping[publish_job];

  // A pass with extrinsic output ends when both its result and its publish
  // report have arrived, in either order or together.
  assign result_end = i_result_valid && in_flight_r[index_t'(i_result.cw)] &&
      (!i_result.extrinsic_sent || publish_seen_r[index_t'(i_result.cw)] ||
      (i_publish_valid && i_publish.cw == i_result.cw));
  assign publish_end = i_publish_valid && in_flight_r[index_t'(i_publish.cw)] &&
      result_seen_r[index_t'(i_publish.cw)] && !(i_result_valid && i_result.cw == i_publish.cw);

  assign result_crc = crc_r[index_t'(i_result.cw)] || (i_result.crc_ok && !i_result.dropped);
  assign result_published = i_result.extrinsic_sent &&
      ((i_publish_valid && i_publish.cw == i_result.cw) ? publish_flip :
      flipped_r[index_t'(i_result.cw)]);
  assign result_park = !result_crc && result_published && !i_extra_closed[result_job] &&
      pass_r[index_t'(i_result.cw)] + 1'b1 < i_max_passes[result_job] && pass_r[index_t'(i_result.cw)] != '1;
  assign publish_park = !crc_r[index_t'(i_publish.cw)] && publish_flip &&
      !i_extra_closed[publish_job] &&
      pass_r[index_t'(i_publish.cw)] + 1'b1 < i_max_passes[publish_job] && pass_r[index_t'(i_publish.cw)] != '1;

  always_comb begin
    o_end_valid = {publish_end, result_end};
    o_end_job[END_RESULT] = result_job;
    o_end_job[END_PUBLISH] = publish_job;
    o_end_final[END_RESULT] = !result_park;
    o_end_final[END_PUBLISH] = !publish_park;
  end

  // one process per entry keeps elaboration of the 512-entry table fast
  logic [CODEWORDS-1:0] stop_now;

  for (genvar cw = 0; cw < CODEWORDS; cw++) begin : g_entry
    assign stop_now[cw] = i_stopping[job_r[cw]];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[cw] <= SOFT_NONE;
        version_r[cw] <= 1'b0;
        job_r[cw] <= '0;
        user_r[cw] <= '0;
        in_flight_r[cw] <= 1'b0;
        result_seen_r[cw] <= 1'b0;
        publish_seen_r[cw] <= 1'b0;
        flipped_r[cw] <= 1'b0;
        crc_r[cw] <= 1'b0;
        pass_r[cw] <= '0;
        wait_extra_r[cw] <= 1'b0;
        retry_r[cw] <= 1'b0;
      end else begin
        // allocation keeps the version bit
        if (i_admit && NUM_CW_JOB_W'(index_t'(index_t'(cw) - index_t'(i_admit_base))) < i_admit_count) begin
          state_r[cw] <= SOFT_NONE;
          job_r[cw] <= i_admit_job;
          user_r[cw] <= i_admit_user;
          in_flight_r[cw] <= 1'b0;
          result_seen_r[cw] <= 1'b0;
          publish_seen_r[cw] <= 1'b0;
          flipped_r[cw] <= 1'b0;
          crc_r[cw] <= 1'b0;
          pass_r[cw] <= '0;
          wait_extra_r[cw] <= 1'b0;
          retry_r[cw] <= 1'b0;
        end else begin
          // codeword reports, first passes and per-codeword passes
          if (i_ready_valid && index_t'(i_ready.cw) == index_t'(cw)) begin
            if (!i_ready.dropped) begin
              in_flight_r[cw] <= 1'b1;
              result_seen_r[cw] <= 1'b0;
              publish_seen_r[cw] <= 1'b0;
              flipped_r[cw] <= 1'b0;
            end else begin
              in_flight_r[cw] <= 1'b0;
              if (pass_r[cw] == '0) begin
                retry_r[cw] <= !i_retry_closed[job_r[cw]] && !i_ready.rewritten;
              end
            end
          end

          // grants
          if (i_grant_valid && index_t'(i_grant_cw) == index_t'(cw)) begin
            in_flight_r[cw] <= 1'b1;
            result_seen_r[cw] <= 1'b0;
            publish_seen_r[cw] <= 1'b0;
            flipped_r[cw] <= 1'b0;
            if (i_grant_retry) begin
              retry_r[cw] <= 1'b0;
            end else begin
              wait_extra_r[cw] <= 1'b0;
              pass_r[cw] <= pass_r[cw] + 1'b1;
            end
          end

          // results and publish reports
          if (i_result_valid && index_t'(i_result.cw) == index_t'(cw)) begin
            result_seen_r[cw] <= 1'b1;
            crc_r[cw] <= result_crc;
            if (result_end) begin
              in_flight_r[cw]  <= 1'b0;
              wait_extra_r[cw] <= result_park;
            end
          end
          if (i_publish_valid && index_t'(i_publish.cw) == index_t'(cw)) begin
            publish_seen_r[cw] <= 1'b1;
            flipped_r[cw] <= i_publish.flipped && !stop_now[cw];
            if (i_publish.flipped && state_r[cw] != SOFT_ABORTED && !stop_now[cw]) begin
              state_r[cw]   <= SOFT_PUBLISHED;
              version_r[cw] <= i_publish.version;
            end
            if (publish_end) begin
              in_flight_r[cw]  <= 1'b0;
              wait_extra_r[cw] <= publish_park;
            end
          end

          // a job closed for further passes, one job per cycle
          if (i_close_valid && job_r[cw] == i_close_job) begin
            if (i_close_extra) begin
              wait_extra_r[cw] <= 1'b0;
            end
            if (i_close_retry) begin
              retry_r[cw] <= 1'b0;
            end
          end

          if (stop_now[cw]) begin
            state_r[cw] <= SOFT_ABORTED;
          end
        end
      end
    end
  end

  assign o_ready_pass  = pass_r[index_t'(i_ready.cw)];
  assign o_grant_pass  = pass_r[index_t'(i_grant_cw)] + 1'b1;
  assign o_result_pass = pass_r[index_t'(i_result.cw)];

  always_comb begin
    for (int cw = 0; cw < CODEWORDS; cw++) begin
      o_cw_soft[cw].state   = state_r[cw];
      o_cw_soft[cw].version = version_r[cw];
    end
  end

  assign o_wait_extra = wait_extra_r;
  assign o_retry = retry_r;
  assign o_in_flight = in_flight_r;
  assign o_user = user_r;
  assign o_job = job_r;

  logic unused_fields;

  assign unused_fields = ^{i_ready.job, i_ready.partial, i_result.job, i_result.engine, i_result.data_written,
                           i_result.iterations, i_result.harq_written};

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid |-> !in_flight_r[index_t'(i_grant_cw)] &&
      (i_grant_retry ? retry_r[index_t'(i_grant_cw)] : wait_extra_r[index_t'(i_grant_cw)]));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && !i_result.dropped |-> in_flight_r[index_t'(i_result.cw)] &&
      !result_seen_r[index_t'(i_result.cw)]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_publish_valid |-> !publish_seen_r[index_t'(i_publish.cw)] && job_r[index_t'(i_publish.cw)] == i_publish.job);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ready_valid && i_ready.extra |-> in_flight_r[index_t'(i_ready.cw)]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wait_extra_r & in_flight_r) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (retry_r & in_flight_r) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (retry_r & wait_extra_r) == '0);

  // a stopping job's report never publishes, and its codeword is aborted from the next cycle
  logic stopped_report_r;
  index_t stopped_index_r;
  logic stopped_version_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_report_r <= 1'b0;
      stopped_index_r <= '0;
      stopped_version_r <= 1'b0;
    end else begin
      stopped_report_r <= i_publish_valid && i_stopping[publish_job];
      stopped_index_r <= index_t'(i_publish.cw);
      stopped_version_r <= version_r[index_t'(i_publish.cw)];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stopped_report_r |-> state_r[stopped_index_r] == SOFT_ABORTED &&
      version_r[stopped_index_r] == stopped_version_r);

endmodule
