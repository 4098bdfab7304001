module bnc_job_account
  import bnc_pkg::*;
  import bnc_control_pkg::*;
#(
    parameter  int CODEWORDS     = NUM_CW,
    parameter  int RECORDS       = 16,
    parameter  int OUTSTANDING_W = 11,
    localparam int RECORD_W      = $clog2(RECORDS),
    localparam int COUNT_W       = NUM_CW_JOB_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input cycle_t i_cycle,
    input logic i_immediate_load,
    input host_job_t i_job,
    input logic i_admit,
    input job_t i_admit_slot,
    input logic [NUM_JOBS-1:0] i_valid,
    input phase_e [NUM_JOBS-1:0] i_phase,
    input end_kind_e [NUM_JOBS-1:0] i_end_kind,
    input logic [NUM_JOBS-1:0][RECORD_W-1:0] i_record,
    input logic [NUM_JOBS-1:0][15:0] i_tag,
    input user_t [NUM_JOBS-1:0] i_user,
    input frame_id_t [NUM_JOBS-1:0] i_frame,
    input cw_t [NUM_JOBS-1:0] i_cw_base,
    input logic [NUM_JOBS-1:0][COUNT_W-1:0] i_num_cw,
    input cycle_t [NUM_JOBS-1:0] i_time,
    input logic [RECORDS-1:0] i_record_input_error,
    input logic [RECORDS-1:0][15:0] i_record_overflow,
    input logic [NUM_JOBS-1:0] i_ready_hit,
    input logic [NUM_JOBS-1:0] i_result_hit,
    input logic [NUM_JOBS-1:0] i_done_hit,
    input logic [NUM_JOBS-1:0] i_reserve_hit,
    input logic [NUM_JOBS-1:0] i_skip_hit,
    input logic i_queue_push,
    input job_t i_queue_job,
    input logic i_result_take,
    input decode_result_t i_result,
    input logic i_result_extra,
    input logic [NUM_JOBS-1:0][1:0] i_final_add,
    input logic [NUM_JOBS-1:0] i_drop_add,
    input logic [NUM_JOBS-1:0] i_slot_drop_add,
    input logic [NUM_JOBS-1:0] i_drop_undecoded,
    input logic [NUM_JOBS-1:0][COUNT_W-1:0] i_closed_final,
    input logic [NUM_JOBS-1:0][COUNT_W-1:0] i_closed_drops,
    input logic i_cw_ready_valid,
    input cw_ready_t i_cw_ready,
    input dma_done_t i_dma_done,
    output logic [NUM_JOBS-1:0][COUNT_W-1:0] o_ready,
    output logic [NUM_JOBS-1:0][COUNT_W-1:0] o_next,
    output logic [NUM_JOBS-1:0][COUNT_W-1:0] o_issued,
    output logic [NUM_JOBS-1:0][COUNT_W-1:0] o_results,
    output logic [NUM_JOBS-1:0][COUNT_W-1:0] o_final,
    output logic signed [NUM_JOBS-1:0][OUTSTANDING_W-1:0] o_outstanding,
    output logic [NUM_JOBS-1:0] o_pushed,
    output logic o_immediate_valid,
    output logic o_compl_valid,
    output logic o_compl_valid_nxt,
    input logic i_compl_ready,
    output completion_t o_compl
);

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic [7:0] saturate8(logic [7:0] value, logic increment);
    return (increment && value != '1) ? value + 1'b1 : value;
  endfunction

  function automatic logic [15:0] saturate16(logic [15:0] value, logic increment);
    return (increment && value != '1) ? value + 1'b1 : value;
  endfunction

  function automatic logic [15:0] saturate_add16(logic [15:0] value, logic [15:0] amount);
    logic [16:0] total;
    total = 17'(value) + 17'(amount);
    return total[16] ? '1 : total[15:0];
  endfunction

  // counters
  count_t [NUM_JOBS-1:0] ready_r;
  count_t [NUM_JOBS-1:0] next_r;
  count_t [NUM_JOBS-1:0] issued_r;
  count_t [NUM_JOBS-1:0] results_r;
  count_t [NUM_JOBS-1:0] final_r;
  count_t [NUM_JOBS-1:0] crc_r;
  logic [NUM_JOBS-1:0][15:0] passes_r;
  logic [NUM_JOBS-1:0][15:0] extra_r;
  count_t [NUM_JOBS-1:0] decoded_r;
  logic [NUM_JOBS-1:0][15:0] drops_r;
  logic [NUM_JOBS-1:0][7:0] slot_drops_r;
  logic [NUM_JOBS-1:0][COUNT_W:0] data_done_r;
  logic signed [NUM_JOBS-1:0][OUTSTANDING_W-1:0] outstanding_r;
  logic [NUM_JOBS-1:0][7:0] window_r;
  logic [NUM_JOBS-1:0][7:0] read_error_r;
  logic [NUM_JOBS-1:0][7:0] write_error_r;
  logic [NUM_JOBS-1:0] data_bad_r;
  logic [NUM_JOBS-1:0] harq_bad_r;
  cycle_t [NUM_JOBS-1:0] first_time_r;

  // completions
  logic immediate_valid_r;
  completion_t immediate_r;
  logic [NUM_JOBS-1:0] done_jobs;
  logic done_found;
  job_t done_job;
  logic compl_load;
  logic compl_valid_r;
  logic compl_valid_nxt;
  completion_t compl_r;
  completion_t job_compl;
  logic [NUM_JOBS-1:0] pushed;

  // late and invalid jobs, completed without a slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      immediate_valid_r <= 1'b0;
      immediate_r <= '0;
    end else if (i_immediate_load) begin
      immediate_valid_r <= 1'b1;
      immediate_r <= '0;
      immediate_r.tag <= i_job.desc.tag;
      immediate_r.user <= i_job.desc.user;
      immediate_r.frame_id <= i_job.desc.frame_id;
      // a job of a refused frame reports the frame's loss, not a late push
      if (!i_job.late) begin
        immediate_r.status <= STATUS_INVALID;
      end else if (i_job.refused) begin
        immediate_r.status <= STATUS_INPUT_ERROR;
      end else begin
        immediate_r.status <= STATUS_LATE;
      end
      immediate_r.input_error <= i_job.late && i_job.refused;
      immediate_r.num_cw <= i_job.desc.num_cw;
      immediate_r.invalid_reason <= i_job.late ? INVALID_NONE : i_job.reason;
      immediate_r.done_time <= i_cycle;
    end else if (compl_load && !done_found) begin
      immediate_valid_r <= 1'b0;
    end
  end

  // counters
  always_ff @(posedge i_clk) begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (i_admit && i_admit_slot == job_t'(job)) begin
        ready_r[job] <= '0;
        next_r[job] <= '0;
        issued_r[job] <= '0;
        results_r[job] <= '0;
        final_r[job] <= '0;
        crc_r[job] <= '0;
        passes_r[job] <= '0;
        extra_r[job] <= '0;
        decoded_r[job] <= '0;
        drops_r[job] <= '0;
        slot_drops_r[job] <= '0;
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
        if (i_ready_hit[job]) begin
          ready_r[job] <= ready_r[job] + 1'b1;
        end
        // a codeword closed while waiting for its retry was counted when it was dropped
        drops_r[job] <= saturate_add16(drops_r[job], 16'(i_drop_add[job]));
        slot_drops_r[job] <= saturate8(slot_drops_r[job], i_slot_drop_add[job]);

        // dispatch
        if (i_reserve_hit[job] || i_skip_hit[job]) begin
          next_r[job] <= next_r[job] + 1'b1;
        end
        issued_r[job] <= issued_r[job] + count_t'(i_reserve_hit[job]) +
            count_t'(i_queue_push && i_queue_job == job_t'(job));

        // decode results
        if (i_result_hit[job]) begin
          results_r[job] <= results_r[job] + 1'b1;
          if (!i_result.dropped) begin
            passes_r[job] <= saturate16(passes_r[job], 1'b1);
            extra_r[job]  <= saturate16(extra_r[job], i_result_extra);
            if (!i_result_extra) begin
              decoded_r[job] <= decoded_r[job] + 1'b1;
            end
            if (i_result.crc_ok) begin
              crc_r[job] <= crc_r[job] + 1'b1;
            end
          end
        end
        final_r[job] <= final_r[job] + count_t'(i_final_add[job]) + i_closed_final[job];

        // Writes are counted when a result announces them and again when
        // their responses arrive, in either order.
        outstanding_r[job] <= outstanding_r[job] +
            (i_result_hit[job] ?
            OUTSTANDING_W'(i_result.data_written) + OUTSTANDING_W'(i_result.harq_written) : '0) -
            ((i_done_hit[job] && !i_dma_done.is_read) ? OUTSTANDING_W'(1) : '0);

        // write and read responses
        if (i_done_hit[job]) begin
          window_r[job] <= saturate8(window_r[job], i_dma_done.window);
          if (i_dma_done.is_read) begin
            read_error_r[job] <= saturate8(read_error_r[job], i_dma_done.error);
          end else begin
            write_error_r[job] <= saturate8(write_error_r[job], i_dma_done.error);
          end
          if (!i_dma_done.is_read && i_dma_done.client != 2'(DMA_WRITER_HARQ)) begin
            data_done_r[job] <= data_done_r[job] + 1'b1;
            if (data_done_r[job] + 1'b1 == (COUNT_W + 1)'(i_num_cw[job])) begin
              first_time_r[job] <= i_cycle;
            end
          end
        end

        // validity of the outputs
        if (i_done_hit[job] && (i_dma_done.error || i_dma_done.window)) begin
          if (!i_dma_done.is_read && i_dma_done.client != 2'(DMA_WRITER_HARQ)) begin
            data_bad_r[job] <= 1'b1;
          end else begin
            harq_bad_r[job] <= 1'b1;
          end
        end
        if ((i_cw_ready_valid && i_cw_ready.job == job_t'(job) && i_cw_ready.partial &&
             i_valid[job]) || i_drop_undecoded[job] || i_closed_drops[job] != '0) begin
          harq_bad_r[job] <= 1'b1;
        end
        if (i_result_hit[job] && !i_result.dropped && !i_result.crc_ok &&
            !i_result.harq_written) begin
          harq_bad_r[job] <= 1'b1;
        end
      end
    end
  end

  // completions
  always_comb begin
    done_found = 1'b0;
    done_job   = '0;
    for (int job = NUM_JOBS - 1; job >= 0; job--) begin
      done_jobs[job] = i_valid[job] && i_phase[job] == PHASE_DONE;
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
    input_error = i_end_kind[done_job] == END_INPUT || i_record_input_error[i_record[done_job]];
    job_compl.tag = i_tag[done_job];
    job_compl.user = i_user[done_job];
    job_compl.frame_id = i_frame[done_job];
    job_compl.num_cw = i_num_cw[done_job];
    job_compl.crc_pass = crc_r[done_job];
    job_compl.decode_fail = i_num_cw[done_job] - crc_r[done_job];
    job_compl.passes = passes_r[done_job];
    job_compl.overflow_count = i_record_overflow[i_record[done_job]];
    job_compl.drop_count = drops_r[done_job];
    job_compl.window_count = window_r[done_job];
    job_compl.read_error_count = read_error_r[done_job];
    job_compl.write_error_count = write_error_r[done_job];
    job_compl.invalid_reason = INVALID_NONE;
    job_compl.harq_valid = !harq_bad_r[done_job] && decoded_r[done_job] == i_num_cw[done_job];
    job_compl.data_valid = !data_bad_r[done_job] && decoded_r[done_job] == i_num_cw[done_job];
    job_compl.input_error = input_error;
    job_compl.first_pass_time = first_time_r[done_job];
    job_compl.done_time = i_time[done_job];
    job_compl.extra_passes = extra_r[done_job];
    job_compl.slot_drop_count = slot_drops_r[done_job];
    if (i_end_kind[done_job] == END_ABORT) begin
      job_compl.status = STATUS_ABORT;
    end else if (i_end_kind[done_job] == END_WATCHDOG) begin
      job_compl.status = STATUS_WATCHDOG;
    end else if (input_error) begin
      job_compl.status = STATUS_INPUT_ERROR;
    end else if (window_r[done_job] != '0) begin
      job_compl.status = STATUS_WINDOW;
    end else if (read_error_r[done_job] != '0 || write_error_r[done_job] != '0) begin
      job_compl.status = STATUS_AXI_ERROR;
    end else if (drops_r[done_job] != '0) begin
      job_compl.status = STATUS_QUOTA;
    end else if (crc_r[done_job] != i_num_cw[done_job]) begin
      job_compl.status = STATUS_DECODE_FAIL;
    end else begin
      job_compl.status = STATUS_OK;
    end
  end

  assign compl_valid_nxt = compl_load || (compl_valid_r && !i_compl_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compl_valid_r <= 1'b0;
      compl_r <= '0;
    end else begin
      compl_valid_r <= compl_valid_nxt;
      if (compl_load) begin
        compl_r <= done_found ? job_compl : immediate_r;
      end
    end
  end

  assign o_compl_valid = compl_valid_r;
  assign o_compl_valid_nxt = compl_valid_nxt;
  assign o_compl = compl_r;
  assign o_pushed = pushed;
  assign o_immediate_valid = immediate_valid_r;
  assign o_ready = ready_r;
  assign o_next = next_r;
  assign o_issued = issued_r;
  assign o_results = results_r;
  assign o_final = final_r;
  assign o_outstanding = outstanding_r;

  logic unused_inputs;

  assign unused_inputs = ^{i_job.out_beats, i_job.harq_beats, i_result.cw, i_result.engine,
                           i_result.iterations, i_result.extrinsic_sent, i_cw_ready.extra,
                           i_cw_ready.dropped, i_cw_ready.rewritten, i_dma_done.job, i_dma_done.user};

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_compl_valid && !i_compl_ready |=> o_compl_valid && $stable(
      o_compl
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pushed));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ready_hit != '0 |-> i_cw_ready.cw == ((i_cw_base[i_cw_ready.job] +
      CW_W'(ready_r[i_cw_ready.job])) & cw_t'(CODEWORDS - 1)));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ready_hit != '0 |-> ready_r[i_cw_ready.job] != i_num_cw[i_cw_ready.job]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_take |-> i_valid[i_result.job] && issued_r[i_result.job] != results_r[i_result.job]);

  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_job_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[job] |-> issued_r[job] >= results_r[job] && final_r[job] <= i_num_cw[job]);
  end

`ifndef SYNTHESIS
  // completion, proved at the ports by formal/bnc_scheduler_fv.sv
  logic [NUM_JOBS-1:0] ever_admitted_r;
  logic [NUM_JOBS-1:0] formed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ever_admitted_r <= '0;
      formed_r <= '0;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (i_admit && i_admit_slot == job_t'(job)) begin
          ever_admitted_r[job] <= 1'b1;
          formed_r[job] <= 1'b0;
        end else if (pushed[job]) begin
          formed_r[job] <= 1'b1;
        end
      end
    end
  end

  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_completion_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pushed[job] |-> ever_admitted_r[job] && !formed_r[job]);
  end
`endif

endmodule
