module bnc_codeword_owner_fv
  import bnc_pkg::*;
#(
    parameter int CODEWORDS = 4
) (
    input logic                             i_clk,
    input cycle_t                           i_cycle,
    input cycle_t                           i_watchdog_limit,
    input logic                             i_job_valid,
    input host_job_t                        i_job,
    input logic                             i_abort_valid,
    input logic           [           15:0] i_abort_tag,
    input frame_event_t                     i_event,
    input chan_frame_t                      i_chan_frame,
    input logic                             i_sweep_done_valid,
    input sweep_done_t                      i_sweep_done,
    input logic                             i_cw_ready_valid,
    input cw_ready_t                        i_cw_ready,
    input logic                             i_decode_ready,
    input logic           [NUM_ENGINES-1:0] i_result_valid,
    input decode_result_t [NUM_ENGINES-1:0] i_result,
    input logic                             i_dma_done_valid,
    input dma_done_t                        i_dma_done,
    input logic                             i_publish_valid,
    input publish_t                         i_publish,
    input logic                             i_pass_ready,
    input logic                             i_pass_done_valid,
    input pass_cmd_t                        i_pass_done,
    input logic                             i_compl_ready,
    input job_t                             i_first,
    input job_t                             i_second
);

  import bnc_control_pkg::*;

  localparam int RECORDS = 16;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int COUNT_W = $clog2(RECORDS + 1);
  localparam int INDEX_W = $clog2(CODEWORDS);
  localparam int POS_W = INDEX_W + 1;

  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [CW_W+1:0] span_t;

  // Layout of a frame record in bnc_frame_table, for the probe of its records.
  // It must follow the RTL, and a mismatch shows as failing invariants.
  typedef struct packed {
    logic                started;
    logic                orphan;
    frame_id_t           frame_id;
    logic                chan_done;
    logic                lost;
    logic                input_error;
    logic [SYMBOL_W-1:0] expected;
    logic [SYMBOL_W-1:0] swept;
    logic [SYMBOL_W-1:0] received;
    logic [CW_W:0]       cw_total;
    logic [15:0]         overflow;
    sc_t                 num_sc;
    logic                has_slot;
    slot_t               first_slot;
    logic                slot_due;
    logic                weight_due;
  } frame_record_t;

  logic rst_n;
  job_alloc_t [NUM_JOBS-1:0] jobs;

  bnc_scheduler #(
      .CODEWORDS(CODEWORDS)
  ) u_scheduler (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_cycle           (i_cycle),
      .i_watchdog_limit  (i_watchdog_limit),
      .i_latency_budget  (cycle_t'(0)),
      .i_users           ('0),
      .i_job_valid       (i_job_valid),
      .o_job_ready       (),
      .i_job             (i_job),
      .i_abort_valid     (i_abort_valid),
      .i_abort_tag       (i_abort_tag),
      .o_abort_miss      (),
      .i_event           (i_event),
      .i_chan_frame      (i_chan_frame),
      .i_weight_progress ('0),
      .o_weight_release  (),
      .i_sweep_done_valid(i_sweep_done_valid),
      .i_sweep_done      (i_sweep_done),
      .o_jobs            (jobs),
      .i_cw_ready_valid  (i_cw_ready_valid),
      .i_cw_ready        (i_cw_ready),
      .o_decode_valid    (),
      .i_decode_ready    (i_decode_ready),
      .o_decode          (),
      .i_result_valid    (i_result_valid),
      .o_result_ready    (),
      .i_result          (i_result),
      .i_dma_done_valid  (i_dma_done_valid),
      .i_dma_done        (i_dma_done),
      .i_publish_valid   (i_publish_valid),
      .i_publish         (i_publish),
      .o_cw_soft         (),
      .o_pass_valid      (),
      .i_pass_ready      (i_pass_ready),
      .o_pass            (),
      .i_pass_done_valid (i_pass_done_valid),
      .i_pass_done       (i_pass_done),
      .o_abort_job_valid (),
      .o_abort_job       (),
      .o_compl_valid     (),
      .i_compl_ready     (i_compl_ready),
      .o_compl           ()
  );

  // The proof connects these to registers and nets inside the scheduler
  // after flattening, because the RTL is read apart from this module.
  logic admit;
  host_job_t admit_job;
  job_t slot;
  cw_t alloc;
  logic [CW_W:0] free_count;
  logic retire;
  record_t retire_record;
  logic [CW_W:0] retire_count;
  logic record_new;
  logic start_new;
  record_t head;
  record_t tail;
  logic [COUNT_W-1:0] count;
  logic [RECORDS-1:0] record_valid;
  frame_record_t [RECORDS-1:0] records;
  logic [RECORDS-1:0] given;
  logic [NUM_JOBS-1:0] valid;
  record_t [NUM_JOBS-1:0] job_record;
  logic scheduler_rst_n;

  // reset in the first cycle only
  logic reset_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_done_r <= 1'b1;
  end

  assign rst_n = reset_done_r;

  // The scheduler registers its reset, so it stays in reset one cycle longer
  // than the harness. The ghost state is held in reset and the checks are off
  // for that cycle too, so that an induction step cannot start from a
  // scheduler in reset beside ghost state that has moved on.
  logic stage_rst_n_r = 1'b0;
  logic active;

  always_ff @(posedge i_clk) begin
    stage_rst_n_r <= rst_n;
  end

  assign active = rst_n && stage_rst_n_r;

  // Ghost ring positions carry one bit above the index, so that a full ring
  // and an empty one differ.
  pos_t alloc_pos_r;
  pos_t oldest_pos_r;
  pos_t [RECORDS-1:0] record_base_r;
  logic [CODEWORDS-1:0] held_r;
  job_t [CODEWORDS-1:0] owner_r;
  span_t admit_count;
  span_t freed_count;
  pos_t used;
  record_t newest;

  assign admit_count = span_t'(admit_job.desc.num_cw);
  assign freed_count = span_t'(retire_count);
  assign used = alloc_pos_r - oldest_pos_r;
  assign newest = tail - 1'b1;

  function automatic logic in_range(index_t index, pos_t base, span_t length);
    return span_t'(index_t'(index - index_t'(base))) < length;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!active) begin
      alloc_pos_r <= '0;
      oldest_pos_r <= '0;
      record_base_r <= '0;
      held_r <= '0;
      owner_r <= '0;
    end else begin
      if (retire) begin
        oldest_pos_r <= oldest_pos_r + pos_t'(freed_count);
        for (int index = 0; index < CODEWORDS; index++) begin
          if (in_range(index_t'(index), oldest_pos_r, freed_count)) begin
            held_r[index] <= 1'b0;
          end
        end
      end
      if (admit) begin
        alloc_pos_r <= alloc_pos_r + pos_t'(admit_count);
        for (int index = 0; index < CODEWORDS; index++) begin
          if (in_range(index_t'(index), alloc_pos_r, admit_count)) begin
            held_r[index]  <= 1'b1;
            owner_r[index] <= slot;
          end
        end
      end
      if (record_new || start_new) begin
        record_base_r[tail] <= alloc_pos_r;
      end
    end
  end

  // Record totals are taken out of the probe first, so that an indexed read
  // keeps only this field of the records alive in the proof.
  logic [RECORDS-1:0][CW_W:0] total;

  always_comb begin
    for (int record = 0; record < RECORDS; record++) begin
      total[record] = records[record].cw_total;
    end
  end

  // bases and counts of the slots, taken out of o_jobs for indexed reads
  cw_t [NUM_JOBS-1:0] base;
  logic [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] length;

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      base[job]   = jobs[job].cw_base;
      length[job] = jobs[job].num_cw;
    end
  end

  function automatic logic holds(job_t job, index_t index);
    return valid[job] && NUM_CW_JOB_W'(index_t'(index - index_t'(base[job]))) < length[job];
  endfunction

  // two tracked slots, free values taken in reset, stand for every pair
  job_t first_r;
  job_t second_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      first_r  <= i_first;
      second_r <= i_second;
    end
  end

  // The frame table creates no record at a frame start while every record is
  // in use, whatever the events, so no start overwrites the oldest record.
  always_comb begin
    if (active) begin
      assert (!(start_new && count == COUNT_W'(RECORDS)));
    end
  end

  // properties, in the form the proof takes
  always_comb begin
    if (active) begin
      for (int index = 0; index < CODEWORDS; index++) begin
        // no two valid jobs hold one index
        assert (first_r == second_r || !holds(
            first_r, index_t'(index)
        ) || !holds(
            second_r, index_t'(index)
        ));
        // an index is allocated only while free
        assert (!(admit && in_range(index_t'(index), alloc_pos_r, admit_count) && held_r[index]));
        // an index is freed only while held, and only by the job that holds it,
        // which leaves the job table in the same cycle
        assert (!(retire && in_range(
            index_t'(index), oldest_pos_r, freed_count
        )) || (held_r[index] && valid[owner_r[index]] &&
               job_record[owner_r[index]] == retire_record));
        // a valid job holds only indices allocated to it and not yet freed
        assert (!holds(first_r, index_t'(index)) || (held_r[index] && owner_r[index] == first_r));
        assert (!holds(second_r, index_t'(index)) || (held_r[index] && owner_r[index] == second_r));
        // a job that leaves gives back all of its indices in that cycle
        assert (!(retire && holds(
            first_r, index_t'(index)
        ) && job_record[first_r] == retire_record) || in_range(
            index_t'(index), oldest_pos_r, freed_count
        ));
      end
    end
  end

`ifndef NO_INVARIANTS
  // strengthening invariants
  always_comb begin
    assert (scheduler_rst_n == stage_rst_n_r);
  end

  always_comb begin
    if (active) begin
      // ring counters
      assert (alloc == cw_t'(index_t'(alloc_pos_r)));
      assert (used <= pos_t'(CODEWORDS));
      assert (free_count == (CW_W + 1)'(CODEWORDS) - (CW_W + 1)'(used));

      // frame records in ring order, each a contiguous run of indices
      assert (count <= COUNT_W'(RECORDS));
      assert (tail == head + record_t'(count));
      assert (count != '0 || used == '0);
      for (int record = 0; record < RECORDS; record++) begin
        assert (record_valid[record] == (COUNT_W'(record_t'(record_t'(record) - head)) < count));
        assert (!record_valid[record] || total[record] <= (CW_W + 1)'(CODEWORDS));
        // Weights are given up only by a started or orphaned record, and a
        // record can be released only after that, so the newest record cannot
        // leave while a job still joins it.
        assert (!record_valid[record] || !given[record] || records[record].started ||
                records[record].orphan);
        assert (!record_valid[record] || span_t'(pos_t'(record_base_r[record] - oldest_pos_r)) +
                span_t'(total[record]) <= span_t'(used));
        assert (!record_valid[record] || record_t'(record) != head ||
                record_base_r[record] == oldest_pos_r);
        assert (!record_valid[record] || record_t'(record) != newest ||
                record_base_r[record] + pos_t'(total[record]) == alloc_pos_r);
        assert (!record_valid[record] || record_t'(record) == newest ||
                record_base_r[record_t'(record + 1)] ==
                record_base_r[record] + pos_t'(total[record]));
      end

      // runs of valid records follow one another from the oldest on
      for (int first = 0; first < RECORDS; first++) begin
        for (int second = 0; second < RECORDS; second++) begin
          assert (!(record_valid[first] && record_valid[second] &&
                    record_t'(record_t'(first) - head) < record_t'(record_t'(second) - head)) ||
                  span_t'(pos_t'(record_base_r[first] - oldest_pos_r)) + span_t'(total[first]) <=
                  span_t'(pos_t'(record_base_r[second] - oldest_pos_r)));
        end
      end

      // held exactly in the allocated part of the ring, each index by a valid
      // job that has it in its range and in the run of the job's record
      for (int index = 0; index < CODEWORDS; index++) begin
        assert (held_r[index] == in_range(index_t'(index), oldest_pos_r, span_t'(used)));
        assert (!held_r[index] || (holds(
            owner_r[index], index_t'(index)
        ) && record_valid[job_record[owner_r[index]]] && in_range(
            index_t'(index),
            record_base_r[job_record[owner_r[index]]],
            span_t'(total[job_record[owner_r[index]]])
        )));
      end
    end
  end

`endif

  cover property (@(posedge i_clk) disable iff (!rst_n)
      retire && admit && freed_count != '0 && admit_count != '0);

endmodule
