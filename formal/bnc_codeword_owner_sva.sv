module bnc_codeword_owner_sva
  import bnc_pkg::*;
#(
    parameter int CODEWORDS = NUM_CW
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic                                             i_admit,
    input job_t                                             i_slot,
    input cw_t                                              i_alloc,
    input logic        [NUM_CW_JOB_W-1:0]                   i_admit_count,
    input logic                                             i_retire,
    input logic        [             3:0]                   i_retire_record,
    input logic        [          CW_W:0]                   i_retire_count,
    input logic        [          CW_W:0]                   i_free_count,
    input logic        [    NUM_JOBS-1:0]                   i_valid,
    input logic        [    NUM_JOBS-1:0][             3:0] i_record,
    input cw_t         [    NUM_JOBS-1:0]                   i_cw_base,
    input logic        [    NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] i_num_cw,
    input logic                                             i_decode_valid,
    input decode_cmd_t                                      i_decode,
    input logic                                             i_pass_valid,
    input pass_cmd_t                                        i_pass
);

  localparam int INDEX_W = $clog2(CODEWORDS);

  typedef logic [INDEX_W-1:0] index_t;

  // ghost ownership of every index
  logic [CODEWORDS-1:0] held_r;
  job_t [CODEWORDS-1:0] owner_r;
  index_t oldest;

  assign oldest = index_t'(i_alloc + cw_t'(i_free_count));

  // ranges are walked from their base, so that a cycle costs the indices it touches
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      owner_r <= '0;
    end else begin
      if (i_retire) begin
        for (int step = 0; step < CODEWORDS; step++) begin
          if ((CW_W + 1)'(step) >= i_retire_count) break;
          held_r[index_t'(oldest+index_t'(step))] <= 1'b0;
        end
      end
      if (i_admit) begin
        for (int step = 0; step < CODEWORDS; step++) begin
          if (NUM_CW_JOB_W'(step) >= i_admit_count) break;
          held_r[index_t'(i_alloc)+index_t'(step)]  <= 1'b1;
          owner_r[index_t'(i_alloc)+index_t'(step)] <= i_slot;
        end
      end
    end
  end

  // the rules checked in each cycle
  logic exclusive;
  logic allocated_free;
  logic freed_by_owner;
  logic freed_whole;
  logic holds_own;
  logic decode_own;
  logic pass_own;

  always_comb begin
    logic [CODEWORDS-1:0] seen;
    logic [CODEWORDS-1:0] freed;
    index_t index;
    seen = '0;
    freed = '0;
    allocated_free = 1'b1;
    freed_by_owner = 1'b1;
    if (i_retire) begin
      for (int step = 0; step < CODEWORDS; step++) begin
        if ((CW_W + 1)'(step) >= i_retire_count) break;
        index = oldest + index_t'(step);
        freed[index] = 1'b1;
        if (!(held_r[index] && i_valid[owner_r[index]] &&
              i_record[owner_r[index]] == i_retire_record)) begin
          freed_by_owner = 1'b0;
        end
      end
    end
    if (i_admit) begin
      for (int step = 0; step < CODEWORDS; step++) begin
        if (NUM_CW_JOB_W'(step) >= i_admit_count) break;
        index = index_t'(i_alloc) + index_t'(step);
        if (held_r[index]) allocated_free = 1'b0;
      end
    end

    exclusive   = 1'b1;
    holds_own   = 1'b1;
    freed_whole = 1'b1;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (i_valid[job]) begin
        for (int step = 0; step < CODEWORDS; step++) begin
          if (NUM_CW_JOB_W'(step) >= i_num_cw[job]) break;
          index = index_t'(i_cw_base[job]) + index_t'(step);
          if (seen[index]) exclusive = 1'b0;
          seen[index] = 1'b1;
          if (!held_r[index] || owner_r[index] != job_t'(job)) holds_own = 1'b0;
          if (i_retire && i_record[job] == i_retire_record && !freed[index]) freed_whole = 1'b0;
        end
        // a count past the table size would hold every index more than once
        if ((CW_W + 1)'(i_num_cw[job]) > (CW_W + 1)'(CODEWORDS)) exclusive = 1'b0;
      end
    end

    decode_own = held_r[index_t'(i_decode.cw)] && owner_r[index_t'(i_decode.cw)] == i_decode.job;
    pass_own   = held_r[index_t'(i_pass.cw)] && owner_r[index_t'(i_pass.cw)] == i_pass.job;
  end

  // exclusive ownership of codeword indices
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exclusive);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) allocated_free);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) freed_by_owner);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) freed_whole);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) holds_own);

  // uses of an index by the decoders and the detector
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decode_valid |-> decode_own);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_valid |-> pass_own);

endmodule

bind bnc_scheduler bnc_codeword_owner_sva #(
    .CODEWORDS(CODEWORDS)
) u_codeword_owner (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_admit        (admit),
    .i_slot         (slot),
    .i_alloc        (alloc_r),
    .i_admit_count  (admit_job.desc.num_cw),
    .i_retire       (retire),
    .i_retire_record(retire_record),
    .i_retire_count (retire_cw),
    .i_free_count   (free_cw_r),
    .i_valid        (valid_r),
    .i_record       (record_r),
    .i_cw_base      (cw_base_r),
    .i_num_cw       (num_cw_r),
    .i_decode_valid (o_decode_valid),
    .i_decode       (o_decode),
    .i_pass_valid   (o_pass_valid),
    .i_pass         (o_pass)
);
