module bnc_rr_pages
  import bnc_pkg::*;
  import bnc_rr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [LLR_LANES-1:0] i_charge_valid,
    input user_t [LLR_LANES-1:0] i_charge_user,
    input logic [LLR_LANES-1:0][PAGE_COUNT_W-1:0] i_charge_pages,
    input logic i_release_valid,
    input user_t i_release_user,
    input logic [PAGE_COUNT_W-1:0] i_release_pages,
    output logic [NUM_USERS-1:0][PAGE_TOTAL_W-1:0] o_user_pages,
    output logic [PAGE_TOTAL_W-1:0] o_pool_free,
    output logic [$clog2(ROWS_MAX+1)-1:0] o_stage_count,
    output page_t [ROWS_MAX-1:0] o_stage_pages,
    input logic [$clog2(ROWS_MAX+1)-1:0] i_take_count,
    input job_t i_take_job,
    input logic i_free_valid,
    input page_t i_free_page,
    input user_t i_free_user,
    input logic i_scan_valid,
    input job_t i_scan_job,
    input user_t i_scan_user,
    input logic i_reading_valid,
    input job_t i_reading_job,
    output logic [LLR_PAGES-1:0] o_owner_valid,
    output job_t [LLR_PAGES-1:0] o_owner_job
);

  localparam int STAGE_COUNT_W = $clog2(ROWS_MAX + 1);
  localparam int GROUPS = 16;
  localparam int GROUP_PAGES = LLR_PAGES / GROUPS;
  localparam int GROUP_INDEX_W = $clog2(GROUPS);
  localparam int GROUP_PAGE_W = $clog2(GROUP_PAGES);

  typedef logic [STAGE_COUNT_W-1:0] stage_count_t;

  logic [PAGE_TOTAL_W-1:0] init_r;
  logic init_done;
  page_t [ROWS_MAX-1:0] stage_r;
  stage_count_t stage_count_r;
  stage_count_t remaining;
  page_t [ROWS_MAX-1:0] shifted;
  logic refill;
  page_t refill_page;

  logic fifo_push;
  page_t fifo_push_page;
  logic fifo_push_ready;
  logic fifo_pop_valid;
  logic fifo_pop;
  page_t fifo_pop_page;
  logic [PAGE_W:0] unused_fifo_count;

  logic [NUM_USERS-1:0][PAGE_TOTAL_W-1:0] user_pages_r;
  logic [PAGE_TOTAL_W-1:0] pool_free_r;
  logic [3:0][PAGE_TOTAL_W-1:0] pool_choice;
  logic [LLR_PAGES-1:0] owner_valid_r;
  job_t [LLR_PAGES-1:0] owner_job_r;

  logic [NUM_JOBS-1:0] pending_r;
  user_t [NUM_JOBS-1:0] pending_user_r;
  logic [NUM_JOBS-1:0] startable;
  logic scan_start;
  job_t scan_pick;
  logic scan_active_r;
  job_t scan_job_r;
  user_t scan_user_r;
  logic [LLR_PAGES-1:0] scan_mask_r;
  logic [GROUPS-1:0] group_busy;
  logic [GROUP_INDEX_W-1:0] scan_group;
  logic [GROUP_PAGES-1:0] group_bits;
  logic [GROUP_PAGE_W-1:0] scan_bit;
  logic scan_free;
  page_t scan_page;
  logic free_pick;
  page_t free_pick_page;
  user_t free_pick_user;
  logic free_any;
  page_t free_page;
  user_t free_user;

  // staging, refilled one page per cycle
  assign init_done = init_r == PAGE_TOTAL_W'(LLR_PAGES);
  assign remaining = stage_count_r - i_take_count;
  assign refill = remaining < stage_count_t'(ROWS_MAX) && (!init_done || fifo_pop_valid);
  assign refill_page = init_done ? fifo_pop_page : page_t'(init_r);
  assign fifo_pop = refill && init_done;

  always_comb begin
    for (int slot = 0; slot < ROWS_MAX; slot++) begin
      shifted[slot] = '0;
      for (int take = 0; take <= ROWS_MAX; take++) begin
        if (i_take_count == stage_count_t'(take) && slot + take < ROWS_MAX) begin
          shifted[slot] = stage_r[slot+take];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= '0;
      stage_count_r <= '0;
    end else begin
      if (refill && !init_done) begin
        init_r <= init_r + 1'b1;
      end
      stage_count_r <= remaining + stage_count_t'(refill);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < ROWS_MAX; slot++) begin
      if (refill && remaining == stage_count_t'(slot)) begin
        stage_r[slot] <= refill_page;
      end else begin
        stage_r[slot] <= shifted[slot];
      end
    end
  end

  assign o_stage_count = stage_count_r;
  assign o_stage_pages = stage_r;

  // free list, one page per cycle through a register
  assign free_pick = i_free_valid || scan_free;
  assign free_pick_page = i_free_valid ? i_free_page : scan_page;
  assign free_pick_user = i_free_valid ? i_free_user : scan_user_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_any <= 1'b0;
    end else begin
      free_any <= free_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_pick) begin
      free_page <= free_pick_page;
      free_user <= free_pick_user;
    end
  end

  assign fifo_push = free_any;
  assign fifo_push_page = free_page;

  bnc_fifo #(
      .WIDTH  (PAGE_W),
      .DEPTH  (LLR_PAGES),
      .USE_RAM(1'b1)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fifo_push),
      .o_push_ready(fifo_push_ready),
      .i_push_data (fifo_push_page),
      .o_pop_valid (fifo_pop_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_pop_page),
      .o_count     (unused_fifo_count)
  );

  // owner tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_valid_r <= '0;
    end else begin
      if (free_pick) begin
        owner_valid_r[free_pick_page] <= 1'b0;
      end
      for (int slot = 0; slot < ROWS_MAX; slot++) begin
        if (stage_count_t'(slot) < i_take_count) begin
          owner_valid_r[stage_r[slot]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_job_r <= '0;
    end else begin
      for (int slot = 0; slot < ROWS_MAX; slot++) begin
        if (stage_count_t'(slot) < i_take_count) begin
          owner_job_r[stage_r[slot]] <= i_take_job;
        end
      end
    end
  end

  assign o_owner_valid = owner_valid_r;
  assign o_owner_job   = owner_job_r;

  // Quota counters. The charge decisions arrive late in the cycle, so every sum they can
  // select is formed beforehand and they only drive the final multiplexer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      user_pages_r <= '0;
      pool_free_r  <= PAGE_TOTAL_W'(LLR_PAGES);
    end else begin
      for (int user = 0; user < NUM_USERS; user++) begin
        logic [PAGE_TOTAL_W-1:0] base;
        logic [PAGE_TOTAL_W-1:0] add0;
        logic [PAGE_TOTAL_W-1:0] add1;
        logic [3:0][PAGE_TOTAL_W-1:0] choice;
        base = user_pages_r[user] -
            ((i_release_valid && i_release_user == user_t'(user)) ?
            PAGE_TOTAL_W'(i_release_pages) : '0) -
            PAGE_TOTAL_W'(free_any && free_user == user_t'(user));
        add0 = i_charge_user[0] == user_t'(user) ? PAGE_TOTAL_W'(i_charge_pages[0]) : '0;
        add1 = i_charge_user[1] == user_t'(user) ? PAGE_TOTAL_W'(i_charge_pages[1]) : '0;
        choice = {base + add0 + add1, base + add1, base + add0, base};
        user_pages_r[user] <= choice[i_charge_valid];
      end
      pool_free_r <= pool_choice[i_charge_valid];
    end
  end

  always_comb begin
    logic [PAGE_TOTAL_W-1:0] base;
    base = pool_free_r + (i_release_valid ? PAGE_TOTAL_W'(i_release_pages) : '0) +
        PAGE_TOTAL_W'(free_any);
    pool_choice[0] = base;
    pool_choice[1] = base - PAGE_TOTAL_W'(i_charge_pages[0]);
    pool_choice[2] = base - PAGE_TOTAL_W'(i_charge_pages[1]);
    pool_choice[3] = base - PAGE_TOTAL_W'(i_charge_pages[0]) - PAGE_TOTAL_W'(i_charge_pages[1]);
  end

  assign o_user_pages = user_pages_r;
  assign o_pool_free  = pool_free_r;

  // abort release, one job at a time, one page per cycle
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      startable[job] = pending_r[job] && !(i_reading_valid && i_reading_job == job_t'(job));
    end
  end

  always_comb begin
    scan_pick = '0;
    for (int job = NUM_JOBS - 1; job >= 0; job--) begin
      if (startable[job]) begin
        scan_pick = job_t'(job);
      end
    end
  end

  assign scan_start = !scan_active_r && startable != '0;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_busy[group] = scan_mask_r[group*GROUP_PAGES+:GROUP_PAGES] != '0;
    end
    scan_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_busy[group]) begin
        scan_group = GROUP_INDEX_W'(group);
      end
    end
    group_bits = scan_mask_r[scan_group*GROUP_PAGES+:GROUP_PAGES];
    scan_bit   = '0;
    for (int bit_index = GROUP_PAGES - 1; bit_index >= 0; bit_index--) begin
      if (group_bits[bit_index]) begin
        scan_bit = GROUP_PAGE_W'(bit_index);
      end
    end
  end

  assign scan_page = {scan_group, scan_bit};
  assign scan_free = scan_active_r && group_busy != '0 && !i_free_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      scan_active_r <= 1'b0;
      scan_mask_r <= '0;
    end else begin
      if (scan_start) begin
        scan_active_r <= 1'b1;
        for (int page = 0; page < LLR_PAGES; page++) begin
          scan_mask_r[page] <= owner_valid_r[page] && owner_job_r[page] == scan_pick;
        end
      end else if (scan_active_r) begin
        if (scan_free) begin
          scan_mask_r[scan_page] <= 1'b0;
        end
        if (group_busy == '0) begin
          scan_active_r <= 1'b0;
          pending_r[scan_job_r] <= 1'b0;
        end
      end
      if (i_scan_valid) begin
        pending_r[i_scan_job] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_start) begin
      scan_job_r  <= scan_pick;
      scan_user_r <= pending_user_r[scan_pick];
    end
    if (i_scan_valid) begin
      pending_user_r[i_scan_job] <= i_scan_user;
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_push || fifo_push_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_count <= stage_count_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_pick || owner_valid_r[free_pick_page]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_free_r <= PAGE_TOTAL_W'(LLR_PAGES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_scan_valid && pending_r[i_scan_job]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_active_r && i_take_count != '0 |-> i_take_job != scan_job_r);

  for (genvar slot = 0; slot < ROWS_MAX; slot++) begin : g_take_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_count_t'(slot) < i_take_count |-> !owner_valid_r[stage_r[slot]]);
  end

  for (genvar user = 0; user < NUM_USERS; user++) begin : g_user_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        user_pages_r[user] <= PAGE_TOTAL_W'(LLR_PAGES));
  end

endmodule
