module bnc_chest_intervals
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  job_alloc_t [  NUM_JOBS-1:0] i_jobs,
    input  logic                        i_valid,
    input  logic                        i_first,
    input  sc_t                         i_sc,
    input  logic       [     ANT_W-1:0] i_antenna,
    input  frame_id_t                   i_frame_id,
    input  sc_t                         i_num_sc,
    input  tap_iq_t                     i_data,
    output logic                        o_valid,
    output logic                        o_first,
    output logic                        o_last,
    output sc_t                         o_sc,
    output logic       [     ANT_W-1:0] o_antenna,
    output tap_iq_t                     o_data,
    output logic       [INTERVAL_W-1:0] o_slot,
    output sc_t                         o_offset,
    output logic                        o_slot_ok,
    output logic                        o_close,
    output logic                        o_table_write,
    output logic       [INTERVAL_W-1:0] o_table_index,
    output interval_t                   o_table_entry
);

  localparam int RANGES = NUM_JOBS * NUM_RANGES;

  typedef logic [RANGES-1:0] range_mask_t;

  // stage 1: every active range against k and k + 1
  logic s1_valid_r;
  logic s1_first_r;
  logic s1_last_r;
  logic s1_half_r;
  sc_t s1_sc_r;
  logic [ANT_W-1:0] s1_antenna_r;
  tap_iq_t s1_data_r;
  range_mask_t s1_starts_r;
  range_mask_t s1_ends_r;
  range_mask_t s1_covers_r;
  range_mask_t active;
  sc_t next_sc;

  // stage 2: boundary after k and allocation of k
  logic s2_valid_r;
  logic s2_first_r;
  logic s2_last_r;
  logic s2_end_r;
  logic s2_allocated_r;
  sc_t s2_sc_r;
  logic [ANT_W-1:0] s2_antenna_r;
  tap_iq_t s2_data_r;

  // stage 3: runs between boundaries
  logic run_end_r;
  sc_t run_first_r;
  logic run_ok_r;
  logic [INTERVAL_W-1:0] count_r;
  logic start;
  sc_t run_first;
  logic run_ok;
  logic [INTERVAL_W-1:0] slot;
  logic close;
  logic out_valid_r;
  logic out_first_r;
  logic out_last_r;
  sc_t out_sc_r;
  logic [ANT_W-1:0] out_antenna_r;
  tap_iq_t out_data_r;
  logic [INTERVAL_W-1:0] out_slot_r;
  sc_t out_offset_r;
  logic out_close_r;
  sc_t out_first_sc_r;

  // stage 4: block size of a closed interval
  sc_t length;
  logic [SC_W+1:0] padded;
  logic [LOG2_W-1:0] log2_size;

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      for (int range = 0; range < NUM_RANGES; range++) begin
        active[job*NUM_RANGES+range] = i_jobs[job].valid && i_jobs[job].frame_id == i_frame_id &&
            2'(range) <= i_jobs[job].last_range;
      end
    end
  end

  assign next_sc = i_sc + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_first_r <= i_first;
    s1_last_r <= next_sc == i_num_sc;
    s1_half_r <= next_sc == (i_num_sc >> 1);
    s1_sc_r <= i_sc;
    s1_antenna_r <= i_antenna;
    s1_data_r <= i_data;
    for (int job = 0; job < NUM_JOBS; job++) begin
      for (int range = 0; range < NUM_RANGES; range++) begin
        s1_starts_r[job*NUM_RANGES+range] <= active[job*NUM_RANGES+range] &&
            i_jobs[job].ranges[range].first == next_sc;
        s1_ends_r[job*NUM_RANGES+range] <= active[job*NUM_RANGES+range] &&
            i_jobs[job].ranges[range].last == i_sc;
        s1_covers_r[job*NUM_RANGES+range] <= active[job*NUM_RANGES+range] &&
            i_jobs[job].ranges[range].first <= i_sc && i_sc <= i_jobs[job].ranges[range].last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_first_r <= s1_first_r;
    s2_last_r <= s1_last_r;
    s2_end_r <= s1_last_r || s1_half_r || |s1_starts_r || |s1_ends_r;
    s2_allocated_r <= |s1_covers_r;
    s2_sc_r <= s1_sc_r;
    s2_antenna_r <= s1_antenna_r;
    s2_data_r <= s1_data_r;
  end

  // a run starts after every boundary and is an interval when all of it is allocated
  assign start = s2_first_r || run_end_r;
  assign run_first = start ? s2_sc_r : run_first_r;
  assign run_ok = (start || run_ok_r) && s2_allocated_r;
  assign slot = s2_first_r ? '0 : count_r;
  assign close = s2_end_r && run_ok && slot < INTERVAL_W'(INTERVALS_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_end_r <= 1'b0;
      run_ok_r <= 1'b0;
      count_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= s2_valid_r;
      if (s2_valid_r) begin
        run_end_r <= s2_end_r;
        run_ok_r  <= run_ok;
        count_r   <= slot + INTERVAL_W'(close);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      run_first_r <= run_first;
    end
    out_first_r <= s2_first_r;
    out_last_r <= s2_last_r;
    out_sc_r <= s2_sc_r;
    out_antenna_r <= s2_antenna_r;
    out_data_r <= s2_data_r;
    out_slot_r <= slot;
    out_offset_r <= s2_sc_r - run_first;
    out_close_r <= s2_valid_r && close;
    out_first_sc_r <= run_first;
  end

  assign o_valid = out_valid_r;
  assign o_first = out_first_r;
  assign o_last = out_last_r;
  assign o_sc = out_sc_r;
  assign o_antenna = out_antenna_r;
  assign o_data = out_data_r;
  assign o_slot = out_slot_r;
  assign o_offset = out_offset_r;
  assign o_slot_ok = out_slot_r < INTERVAL_W'(INTERVALS_MAX);
  assign o_close = out_close_r;

  // P is the smallest power of two, at least 64, with P >= L + max(16, ceil(L / 8))
  assign length = out_offset_r + 1'b1;
  assign padded = (SC_W + 2)'(length) + ((length > SC_W'(128)) ? ((SC_W + 2)'(length) + (SC_W + 2)'(7)) >> 3 :
      (SC_W + 2)'(16));

  always_comb begin
    if (padded <= (SC_W + 2)'(64)) log2_size = LOG2_W'(6);
    else if (padded <= (SC_W + 2)'(128)) log2_size = LOG2_W'(7);
    else if (padded <= (SC_W + 2)'(256)) log2_size = LOG2_W'(8);
    else if (padded <= (SC_W + 2)'(512)) log2_size = LOG2_W'(9);
    else log2_size = LOG2_W'(BLOCK_LOG2_MAX);
  end

  assign o_table_write = out_valid_r && out_close_r && out_antenna_r == '0;
  assign o_table_index = out_slot_r;
  assign o_table_entry = '{first: out_first_sc_r, length: length, log2_size: log2_size};

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_first |-> $past(i_valid));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= INTERVAL_W'(INTERVALS_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close |-> o_valid && o_slot_ok);

endmodule
