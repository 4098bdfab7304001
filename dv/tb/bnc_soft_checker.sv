module bnc_soft_checker
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
#(
    parameter bit DETECTOR_PROBE = 1'b1
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input cw_soft_t    [    NUM_CW-1:0] cw_soft,
    input logic                         soft_wr_valid,
    input logic                         soft_wr_ready,
    input slot_t                        soft_wr_slot,
    input sc_t                          soft_wr_sc,
    input logic        [   LAYER_W-1:0] soft_wr_layer,
    input logic                         soft_wr_version,
    input soft_value_t                  soft_wr_data,
    input logic                         publish_valid,
    input publish_t                     publish,
    input logic                         soft_rd_valid,
    input slot_t                        soft_rd_slot,
    input sc_t                          soft_rd_sc,
    input logic        [NUM_LAYERS-1:0] soft_rd_version,
    input cw_t                          i_write_cw,
    input owner_word_t                  i_owner,
    input soft_value_t [NUM_LAYERS-1:0] i_prior,
    input job_alloc_t  [  NUM_JOBS-1:0] i_jobs,
    input logic                         i_stop_valid,
    input job_t                         i_stop_job,
    input logic                         i_admit_valid,
    input logic                         i_admit_ready,
    input host_job_t                    i_admit,
    input logic                         i_abort_valid,
    input logic        [          15:0] i_abort_tag
);

  localparam int WORDS = 2 * NUM_SLOTS * SC_MAX * NUM_LAYERS;
  localparam soft_value_t ZERO_PRIOR = '{variance: SOFT_VAR_ONE, im: '0, re: '0};

  function automatic int word(logic version, slot_t slot, sc_t sc, int layer);
    return ((int'(version) * NUM_SLOTS + int'(slot)) * SC_MAX + int'(sc)) * NUM_LAYERS + layer;
  endfunction

  logic write;

  assign write = soft_wr_valid && soft_wr_ready;

  // shadow of the soft store, each word tagged with the stream that wrote it
  soft_value_t shadow_data[WORDS];
  int unsigned shadow_stream[WORDS];

  // streams are numbered from 1 and never reused, so a word from before a reset never matches
  int unsigned stream = 1;
  logic stream_wrote_r;
  cw_t stream_cw_r;
  logic stream_version_r;

  // per codeword: version under write, and the stream that was last published
  logic [NUM_CW-1:0] writing_r;
  logic [NUM_CW-1:0] writing_version_r;
  logic [NUM_CW-1:0] published_r;
  logic [NUM_CW-1:0] published_version_r;
  int unsigned published_stream_r[NUM_CW];

  always_ff @(posedge i_clk) begin
    if (write) begin
      shadow_data[word(
          soft_wr_version, soft_wr_slot, soft_wr_sc, int'(soft_wr_layer)
      )] <= soft_wr_data;
      shadow_stream[word(soft_wr_version, soft_wr_slot, soft_wr_sc, int'(soft_wr_layer))] <= stream;
    end
    if (publish_valid) begin
      stream <= stream + 1;
    end
    if (publish_valid && publish.flipped) begin
      published_stream_r[publish.cw] <= stream;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_wrote_r <= 1'b0;
      writing_r <= '0;
      published_r <= '0;
    end else begin
      // allocation and abort end the published state
      for (int cw = 0; cw < NUM_CW; cw++) begin
        if (cw_soft[cw].state != SOFT_PUBLISHED) begin
          published_r[cw] <= 1'b0;
        end
      end

      if (write) begin
        stream_wrote_r <= 1'b1;
        stream_cw_r <= i_write_cw;
        stream_version_r <= soft_wr_version;
        writing_r[i_write_cw] <= 1'b1;
        writing_version_r[i_write_cw] <= soft_wr_version;
      end

      // a report ends the stream, flipped or abandoned
      if (publish_valid) begin
        stream_wrote_r <= 1'b0;
        writing_r[publish.cw] <= 1'b0;
        if (publish.flipped) begin
          published_r[publish.cw] <= 1'b1;
          published_version_r[publish.cw] <= publish.version;
        end
      end
    end
  end

  // codeword state. A host abort makes the jobs with its TAG stop in the cycle it reaches the
  // scheduler, but only the stop notice that follows shows that the abort found the job open, so
  // a fault seen before the notice is held and reported with it. A watchdog or input-error stop is
  // seen from its notice on. Every codeword of a stopped job stays aborted until its index is
  // allocated to a new job.
  localparam int STOP_NOTICE_LIMIT = 80;

  logic [15:0] tag_by_job[2**FRAME_ID_W][NUM_USERS];
  job_t cw_job_r[NUM_CW];
  logic [NUM_CW-1:0] aborted_r;
  job_alloc_t [NUM_JOBS-1:0] jobs_r;
  logic jobs_seen_r;
  logic [NUM_JOBS-1:0] pending_r;
  int pending_age_r[NUM_JOBS];
  logic [NUM_JOBS-1:0] held_fault_r;
  string held_text_r[NUM_JOBS];
  logic [NUM_JOBS-1:0] pending_fault;
  string pending_text[NUM_JOBS];

  function automatic logic job_new(job_alloc_t now, job_alloc_t previous);
    return now.valid && (!previous.valid || now.cw_base != previous.cw_base ||
                         now.user != previous.user || now.frame_id != previous.frame_id);
  endfunction

  function automatic logic in_job(cw_t cw, job_alloc_t job);
    return job.valid && (CW_W'(int'(cw) - int'(job.cw_base)) < CW_W'(job.num_cw));
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_admit_valid && i_admit_ready && !i_admit.late && i_admit.reason == INVALID_NONE) begin
      tag_by_job[i_admit.desc.frame_id][i_admit.desc.user] <= i_admit.desc.tag;
    end
  end

  logic held_fault_now;
  string held_fault_text;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborted_r <= '0;
      jobs_seen_r <= 1'b0;
      pending_r <= '0;
      held_fault_r <= '0;
    end else begin
      jobs_r <= i_jobs;
      jobs_seen_r <= 1'b1;

      // allocation
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (!jobs_seen_r || job_new(i_jobs[job], jobs_r[job])) begin
          for (int index = 0; index < int'(i_jobs[job].num_cw); index++) begin
            aborted_r[CW_W'(int'(i_jobs[job].cw_base) + index)] <= 1'b0;
            cw_job_r[CW_W'(int'(i_jobs[job].cw_base) + index)] <= JOB_W'(job);
          end
        end
      end

      // stop cycle of a host abort
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (pending_r[job]) begin
          pending_age_r[job] <= pending_age_r[job] + 1;
          if (pending_age_r[job] >= STOP_NOTICE_LIMIT) begin
            pending_r[job] <= 1'b0;
            held_fault_r[job] <= 1'b0;
          end
        end
        if (i_abort_valid && i_jobs[job].valid && !i_jobs[job].stopped &&
            tag_by_job[i_jobs[job].frame_id][i_jobs[job].user] == i_abort_tag && !pending_r[job]) begin
          pending_r[job] <= 1'b1;
          pending_age_r[job] <= 0;
          held_fault_r[job] <= 1'b0;
        end
      end

      // faults before the stop notice
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (pending_r[job] && !held_fault_r[job] && pending_fault[job]) begin
          held_fault_r[job] <= 1'b1;
          held_text_r[job] <= pending_text[job];
        end
      end

      // stop notice
      if (i_stop_valid) begin
        pending_r[i_stop_job] <= 1'b0;
        held_fault_r[i_stop_job] <= 1'b0;
        for (int index = 0; index < int'(i_jobs[i_stop_job].num_cw); index++) begin
          aborted_r[CW_W'(int'(i_jobs[i_stop_job].cw_base) + index)] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    held_fault_now = i_stop_valid && held_fault_r[i_stop_job];
    held_fault_text = held_text_r[i_stop_job];
  end

  // stopping codewords, the confirmed ones and those of a job waiting for its stop notice
  logic [NUM_CW-1:0] stopping;
  logic [NUM_CW-1:0] state_wrong;

  always_comb begin
    for (int cw = 0; cw < NUM_CW; cw++) begin
      stopping[cw] = aborted_r[cw] ||
          (pending_r[cw_job_r[cw]] && in_job(CW_W'(cw), i_jobs[cw_job_r[cw]]));
      state_wrong[cw] = aborted_r[cw] ? cw_soft[cw].state == SOFT_PUBLISHED :
          stopping[cw] && cw_soft[cw].state != SOFT_ABORTED;
    end
  end

  // owner lookup, one cycle before the soft-store read as in the detector
  logic [NUM_LAYERS-1:0] lookup_used_r;
  logic [NUM_LAYERS-1:0] lookup_aborted_r;
  logic [NUM_LAYERS-1:0] lookup_pending_r;
  logic [NUM_LAYERS-1:0] lookup_version_r;
  logic [NUM_LAYERS-1:0] lookup_agree_r;
  cw_t [NUM_LAYERS-1:0] lookup_cw_r;
  int unsigned lookup_stream_r[NUM_LAYERS];

  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      lookup_used_r[layer] <= i_owner[layer].owned &&
          cw_soft[i_owner[layer].cw].state == SOFT_PUBLISHED;
      lookup_aborted_r[layer] <= i_owner[layer].owned && aborted_r[i_owner[layer].cw];
      lookup_pending_r[layer] <= i_owner[layer].owned && stopping[i_owner[layer].cw] &&
          !aborted_r[i_owner[layer].cw];
      lookup_version_r[layer] <= cw_soft[i_owner[layer].cw].version;
      lookup_agree_r[layer] <= published_r[i_owner[layer].cw] &&
          published_version_r[i_owner[layer].cw] == cw_soft[i_owner[layer].cw].version;
      lookup_cw_r[layer] <= i_owner[layer].cw;
      lookup_stream_r[layer] <= published_stream_r[i_owner[layer].cw];
    end
  end

  // per job, the first fault of its codewords while the stop notice is awaited
  always_comb begin
    pending_fault = '0;
    for (int job = 0; job < NUM_JOBS; job++) pending_text[job] = "";
    for (int cw = 0; cw < NUM_CW; cw++) begin
      if (state_wrong[cw] && !aborted_r[cw] && !pending_fault[cw_job_r[cw]]) begin
        pending_fault[cw_job_r[cw]] = 1'b1;
        pending_text[cw_job_r[cw]] = $sformatf("codeword %0d shows state %0d after its stop cycle", cw,
                                               cw_soft[cw].state);
      end
    end
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (soft_rd_valid && lookup_used_r[layer] && lookup_pending_r[layer] &&
          !pending_fault[cw_job_r[lookup_cw_r[layer]]]) begin
        pending_fault[cw_job_r[lookup_cw_r[layer]]] = 1'b1;
        pending_text[cw_job_r[lookup_cw_r[layer]]] = $sformatf(
            "soft-store read of slot %0d sc %0d takes codeword %0d as published after its stop cycle",
            soft_rd_slot, soft_rd_sc, lookup_cw_r[layer]);
      end
    end
  end

  // soft-store read
  logic [NUM_LAYERS-1:0] read_written;
  logic [NUM_LAYERS-1:0] read_source_ok;
  soft_value_t [NUM_LAYERS-1:0] read_expect;

  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      int index;
      index = word(soft_rd_version[layer], soft_rd_slot, soft_rd_sc, layer);
      read_written[layer] = lookup_used_r[layer] && writing_r[lookup_cw_r[layer]] &&
          writing_version_r[lookup_cw_r[layer]] == soft_rd_version[layer];
      read_source_ok[layer] = !lookup_used_r[layer] || lookup_aborted_r[layer] ||
          (lookup_agree_r[layer] && soft_rd_version[layer] == lookup_version_r[layer] &&
           shadow_stream[index] == lookup_stream_r[layer]);
      read_expect[layer] = lookup_used_r[layer] && !lookup_aborted_r[layer] ? shadow_data[index] :
          ZERO_PRIOR;
    end
  end

  // priors reach the datapath SOFT_RD_LATENCY cycles after the read
  localparam int LAST = SOFT_RD_LATENCY - 1;

  logic [LAST:0] prior_valid_r;
  logic [LAST:0][NUM_LAYERS-1:0] prior_source_ok_r;
  logic [LAST:0][NUM_LAYERS-1:0] prior_used_r;
  logic [LAST:0][NUM_LAYERS-1:0] prior_aborted_r;
  soft_value_t [LAST:0][NUM_LAYERS-1:0] prior_expect_r;
  logic [NUM_LAYERS-1:0] prior_wrong;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prior_valid_r <= '0;
    end else begin
      prior_valid_r <= {prior_valid_r[LAST-1:0], soft_rd_valid};
    end
    prior_source_ok_r <= {prior_source_ok_r[LAST-1:0], read_source_ok};
    prior_used_r <= {prior_used_r[LAST-1:0], lookup_used_r};
    prior_aborted_r <= {prior_aborted_r[LAST-1:0], lookup_aborted_r};
    prior_expect_r <= {prior_expect_r[LAST-1:0], read_expect};
  end

  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      prior_wrong[layer] = !prior_source_ok_r[LAST][layer] ||
          i_prior[layer] != prior_expect_r[LAST][layer];
    end
  end

  // run totals
  int read_count = 0;
  int published_count = 0;
  int zero_count = 0;
  int flip_count = 0;
  int abandon_count = 0;
  int aborted_count = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && prior_valid_r[LAST]) begin
      read_count <= read_count + 1;
      published_count <= published_count + $countones(prior_used_r[LAST]);
      zero_count <= zero_count + NUM_LAYERS - $countones(prior_used_r[LAST]);
      aborted_count <= aborted_count + $countones(prior_aborted_r[LAST]);
    end
    if (i_rst_n && publish_valid) begin
      flip_count <= flip_count + int'(publish.flipped);
      abandon_count <= abandon_count + int'(!publish.flipped);
    end
  end

  final begin
    if (DETECTOR_PROBE) begin
      $display(
          "soft checker: %0d extra-pass reads, %0d published priors, %0d zero priors, %0d flips, %0d abandoned streams, %0d aborted-owner priors",
          read_count, published_count, zero_count, flip_count, abandon_count, aborted_count);
    end else begin
      $display(
          "soft checker: %0d extra-pass reads, %0d flips, %0d abandoned streams, owner and prior checks off",
          read_count, flip_count, abandon_count);
    end
  end

  // assertions
  // These need the detector's owner word and priors, which a netlist of the
  // detector does not keep, so a netlist run of it turns them off.
  if (DETECTOR_PROBE) begin : g_detector_probe
    a_soft_read_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_rd_valid |-> read_written == '0)
    else
      $error(
          "soft-store read of slot %0d sc %0d hits a version under write (layers %b)",
          soft_rd_slot,
          soft_rd_sc,
          read_written
      );

    a_soft_prior_published :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) prior_valid_r[LAST] |-> prior_wrong == '0)
    else $error("extra-pass prior neither published nor zero prior (layers %b)", prior_wrong);

    // an aborted owner is never read, whatever the scheduler's state shows
    a_soft_aborted_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        soft_rd_valid |-> (lookup_used_r & lookup_aborted_r) == '0)
    else
      $error(
          "soft-store read of slot %0d sc %0d takes an aborted owner as published (layers %b)",
          soft_rd_slot,
          soft_rd_sc,
          lookup_used_r & lookup_aborted_r
      );
  end

  a_soft_aborted_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_wrong & aborted_r) == '0)
  else $error("a codeword of a stopped job shows SOFT_PUBLISHED");

  a_soft_stop_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !held_fault_now)
  else $error("job %0d, aborted by the host: %s", i_stop_job, held_fault_text);

  // the bookkeeping relies on streams that do not overlap
  a_soft_stream_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && stream_wrote_r |-> i_write_cw == stream_cw_r && soft_wr_version == stream_version_r);
  a_soft_publish_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      publish_valid && stream_wrote_r |->
      !write && publish.cw == stream_cw_r && publish.version == stream_version_r);

endmodule

// the soft-store write carries no codeword, so it is taken from the remapper's output stage
`ifdef BNC_NETLIST_DETECTOR
`define BNC_SOFT_CHECKER_PROBE 1'b0
`else
`define BNC_SOFT_CHECKER_PROBE 1'b1
`endif

bind bnc_top bnc_soft_checker #(
    .DETECTOR_PROBE(`BNC_SOFT_CHECKER_PROBE)
) u_soft_checker (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .cw_soft        (cw_soft),
    .soft_wr_valid  (soft_wr_valid),
    .soft_wr_ready  (soft_wr_ready),
    .soft_wr_slot   (soft_wr_slot),
    .soft_wr_sc     (soft_wr_sc),
    .soft_wr_layer  (soft_wr_layer),
    .soft_wr_version(soft_wr_version),
    .soft_wr_data   (soft_wr_data),
    .publish_valid  (publish_valid),
    .publish        (publish),
    .soft_rd_valid  (soft_rd_valid),
    .soft_rd_slot   (soft_rd_slot),
    .soft_rd_sc     (soft_rd_sc),
    .soft_rd_version(soft_rd_version),
    .i_write_cw     (u_remapper.u_output.cw_r),
`ifdef BNC_NETLIST_DETECTOR
    .i_owner        ('0),
    .i_prior        ('0),
`else
    .i_owner        (u_detector.owner_rd_data),
    .i_prior        (u_detector.prior),
`endif
    .i_jobs         (u_scheduler.o_jobs),
    .i_stop_valid   (u_scheduler.o_abort_job_valid),
    .i_stop_job     (u_scheduler.o_abort_job),
    .i_admit_valid  (u_host.o_job_valid),
    .i_admit_ready  (u_host.i_job_ready),
    .i_admit        (u_host.o_job),
    .i_abort_valid  (u_host.o_abort_valid),
    .i_abort_tag    (u_host.o_abort_tag)
);
