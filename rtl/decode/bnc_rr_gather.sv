module bnc_rr_gather
  import bnc_pkg::*;
  import bnc_rr_pkg::*;
#(
    parameter int RECORD_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_block_rst_n,
    input user_cfg_t [NUM_USERS-1:0] i_users,
    input job_alloc_t [NUM_JOBS-1:0] i_jobs,
    input logic i_llr_valid,
    output logic o_llr_ready,
    input llr_beat_t i_llr,
    input logic i_abort_valid,
    input job_t i_abort_job,
    input logic [NUM_USERS-1:0][PAGE_TOTAL_W-1:0] i_user_pages,
    input logic [PAGE_TOTAL_W-1:0] i_pool_free,
    output logic [LLR_LANES-1:0] o_charge_valid,
    output user_t [LLR_LANES-1:0] o_charge_user,
    output logic [LLR_LANES-1:0][PAGE_COUNT_W-1:0] o_charge_pages,
    output logic o_record_valid,
    output beat_record_t o_record,
    input logic [$clog2(RECORD_DEPTH+1)-1:0] i_record_count,
    input logic i_record_pop,
    output logic [NUM_JOBS-1:0] o_dead
);

  localparam int COUNT_W = $clog2(RECORD_DEPTH + 1);

  typedef logic [WORD_LLRS-1:0][LLR_W-1:0] row_llrs_t;

  typedef struct packed {
    logic                    open;
    logic                    dropped;
    logic                    partial;
    logic                    rewritten;
    cw_t                     cw;
    job_t                    job;
    user_t                   user;
    logic [3:0]              bits;
    logic [COLUMN_W-1:0]     columns;
    logic [WORDS_W-1:0]      words;
    logic [PAGE_COUNT_W-1:0] pages;
    logic [COLUMN_W-1:0]     next;
  } open_t;

  // input register with the page need of each lane
  llr_beat_t beat_r;
  logic beat_valid_r;
  logic [LLR_LANES-1:0][WORDS_W-1:0] words_r;
  logic [LLR_LANES-1:0][PAGE_COUNT_W-1:0] pages_r;
  logic accept;

  open_t [CONTEXTS-1:0] open_r;
  logic [NUM_JOBS-1:0] dead_r;
  logic [NUM_JOBS-1:0] abort_pending_r;

  logic [LLR_LANES-1:0] take;
  logic [LLR_LANES-1:0] opening;
  logic [LLR_LANES-1:0] accepted;
  logic [LLR_LANES-1:0] store;
  logic [LLR_LANES-1:0] group_done;
  open_t [LLR_LANES-1:0] state_in;
  open_t [LLR_LANES-1:0] state_out;
  logic [LLR_LANES-1:0][POSITION_W-1:0] position;
  row_llrs_t [LLR_LANES-1:0][ROWS_MAX-1:0] gathered;

  typedef logic [ROWS_MAX-1:0][LLR_W-1:0] column_llrs_t;

  typedef struct packed {
    logic                  valid;
    context_t              target;
    logic [POSITION_W-1:0] position;
    column_llrs_t          llr;
  } column_write_t;

  logic [LLR_LANES-1:0] read_enable;
  context_t [LLR_LANES-1:0] read_context;
  column_llrs_t [LLR_LANES-1:0][LLR_LANES-1:0][WORD_LLRS-1:0] stored;
  logic [CONTEXTS-1:0][WORD_LLRS-1:0] lane1_wrote_r;
  column_write_t [LLR_LANES-1:0] written_r;
  beat_record_t beat_record;
  logic beat_push;

  logic llr_ready_r;
  logic llr_ready_port_r;
  logic llr_ready_nxt;
  logic [NUM_JOBS-1:0] abort_pending_nxt;
  logic [COUNT_W-1:0] record_count_nxt;

  logic abort_push;
  job_t abort_pick;
  logic abort_extra;
  context_t abort_context;
  group_record_t abort_record;
  group_record_t extra_abort_record;
  logic push;
  logic room;

  // input stage
  // Room counts a record for every beat in the stage, pushed or not. The ready is
  // registered from the next record count and abort state, and the port reads a copy
  // of its own because the internal one loads every input register. The copy takes
  // the raw reset in as well, so it drops with the unit reset without a gate after it.
  assign record_count_nxt = COUNT_W'(i_record_count) + COUNT_W'(push) - COUNT_W'(i_record_pop);
  assign room = record_count_nxt + COUNT_W'(accept) < COUNT_W'(RECORD_DEPTH);
  assign llr_ready_nxt = abort_pending_nxt == '0 && room;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_ready_r <= 1'b1;
    end else begin
      llr_ready_r <= llr_ready_nxt;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_ready_port_r <= i_block_rst_n;
    end else begin
      llr_ready_port_r <= i_block_rst_n && llr_ready_nxt;
    end
  end

  assign o_llr_ready = llr_ready_port_r;
  assign accept = i_llr_valid && i_rst_n && llr_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      beat_r <= i_llr;
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        words_r[lane] <= WORDS_W'((i_llr[lane].columns + COLUMN_W'(WORD_LLRS - 1)) >> POSITION_W);
        pages_r[lane] <= PAGE_COUNT_W'(((CW_WORD_W)'(i_llr[lane].bits) *
            CW_WORD_W'((i_llr[lane].columns + COLUMN_W'(WORD_LLRS - 1)) >> POSITION_W) +
            CW_WORD_W'(PAGE_WORDS - 1)) >> $clog2(
            PAGE_WORDS
        ));
      end
    end
  end

  typedef struct packed {
    logic  take;
    logic  opening;
    logic  accepted;
    open_t state;
  } lane_step_t;

  // one lane against the state its job is in, with the pages lane 0 already took
  typedef struct packed {
    logic                valid;
    logic                rewritten;
    cw_t                 cw;
    job_t                job;
    logic [3:0]          bits;
    logic [COLUMN_W-1:0] column;
    logic [COLUMN_W-1:0] columns;
    logic                last;
  } lane_head_t;

  function automatic lane_step_t lane_step(
      lane_head_t lane, logic present, open_t state, logic live, user_t user, logic fits,
      logic [WORDS_W-1:0] words, logic [PAGE_COUNT_W-1:0] pages);
    lane_step_t step;
    step.take = present && lane.valid && live;
    step.opening = step.take && !state.open;
    // a codeword opened by a rewritten lane is dropped at once and takes no page
    step.accepted = !step.opening ? !state.dropped : !lane.rewritten && fits;
    step.state = state;
    if (step.opening) begin
      step.state.open = 1'b1;
      step.state.dropped = !step.accepted;
      step.state.partial = lane.column != '0;
      step.state.rewritten = lane.rewritten;
      step.state.cw = lane.cw;
      step.state.job = lane.job;
      step.state.user = user;
      step.state.bits = lane.bits;
      step.state.columns = lane.columns;
      step.state.words = words;
      step.state.pages = pages;
    end else if (step.take) begin
      if (lane.column != state.next || lane.cw != state.cw) begin
        step.state.partial = 1'b1;
      end
      if (lane.rewritten) begin
        step.state.rewritten = 1'b1;
      end
    end
    step.state.next = lane.column + 1'b1;
    if (step.take && lane.last) begin
      step.state.open = 1'b0;
    end
    return step;
  endfunction

  lane_head_t [LLR_LANES-1:0] heads;

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      heads[lane] = '{
          valid: beat_r[lane].valid,
          rewritten: beat_r[lane].rewritten,
          cw: beat_r[lane].cw,
          job: beat_r[lane].job,
          bits: beat_r[lane].bits,
          column: beat_r[lane].column,
          columns: beat_r[lane].columns,
          last: beat_r[lane].last
      };
    end
  end

  lane_step_t step0;
  lane_step_t step1;
  job_t job0;
  job_t job1;
  context_t context0;
  context_t context1;
  context_t [LLR_LANES-1:0] contexts;
  user_t user0;
  user_t user1;
  logic same_context;
  open_t state1;
  logic [NUM_USERS-1:0] quota_fit0;
  logic [NUM_USERS-1:0] quota_fit1;
  logic [NUM_USERS-1:0] quota_fit_both;
  logic pool_fit0;
  logic pool_fit1;
  logic pool_fit_both;
  logic fits0;
  logic fits1;

  assign job0 = beat_r[0].job;
  assign job1 = beat_r[1].job;
  assign context0 = context_of(job0, beat_r[0].extra);
  assign context1 = context_of(job1, beat_r[1].extra);
  assign contexts = {context1, context0};
  assign user0 = i_jobs[job0].user;
  assign user1 = i_jobs[job1].user;

  // Quota checks for every user, with and without lane 0's pages counted against lane 1.
  // The job table only selects among them, so its user field does not reach the adders.
  always_comb begin
    for (int user = 0; user < NUM_USERS; user++) begin
      logic [PAGE_TOTAL_W:0] held;
      logic [PAGE_TOTAL_W:0] quota;
      held = (PAGE_TOTAL_W + 1)'(i_user_pages[user]);
      quota = (PAGE_TOTAL_W + 1)'(i_users[user].quota);
      quota_fit0[user] = held + (PAGE_TOTAL_W + 1)'(pages_r[0]) <= quota;
      quota_fit1[user] = held + (PAGE_TOTAL_W + 1)'(pages_r[1]) <= quota;
      quota_fit_both[user] = held + (PAGE_TOTAL_W + 1)'(pages_r[1]) +
          (PAGE_TOTAL_W + 1)'(pages_r[0]) <= quota;
    end
  end

  assign pool_fit0 = (PAGE_TOTAL_W + 1)'(pages_r[0]) <= (PAGE_TOTAL_W + 1)'(i_pool_free);
  assign pool_fit1 = (PAGE_TOTAL_W + 1)'(pages_r[1]) <= (PAGE_TOTAL_W + 1)'(i_pool_free);
  assign pool_fit_both = (PAGE_TOTAL_W + 1)'(pages_r[1]) <=
      (PAGE_TOTAL_W + 1)'(i_pool_free) - (PAGE_TOTAL_W + 1)'(pages_r[0]);

  // lane 0
  assign fits0 = quota_fit0[user0] && pool_fit0;
  assign step0 = lane_step(
      heads[0],
      beat_valid_r,
      open_r[context0],
      i_jobs[job0].valid && !i_jobs[job0].stopped && !dead_r[job0],
      user0,
      fits0,
      words_r[0],
      pages_r[0]
  );

  // lane 1, after lane 0
  assign same_context = step0.take && context0 == context1;
  assign state1 = same_context ? step0.state : open_r[context1];
  assign fits1 = (o_charge_valid[0] && user0 == user1 ? quota_fit_both[user1] : quota_fit1[user1]) &&
      (o_charge_valid[0] ? pool_fit_both : pool_fit1);
  assign step1 = lane_step(
      heads[1],
      beat_valid_r,
      state1,
      i_jobs[job1].valid && !i_jobs[job1].stopped && !dead_r[job1],
      user1,
      fits1,
      words_r[1],
      pages_r[1]
  );

  always_comb begin
    take = {step1.take, step0.take};
    opening = {step1.opening, step0.opening};
    accepted = {step1.accepted, step0.accepted};
    state_in = {state1, open_r[context0]};
    state_out = {step1.state, step0.state};
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      position[lane] = beat_r[lane].column[POSITION_W-1:0];
      store[lane] = take[lane] && accepted[lane];
      group_done[lane] = position[lane] == '1 || beat_r[lane].last;
    end
  end

  // Write-combining buffers. Every lane writes its own set of arrays and every lane reads
  // its own copy of each, so two columns go in and two groups come out in one cycle. A
  // group's read is issued as its last column is accepted, one cycle ahead of the record.
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      read_enable[lane] = accept && i_llr[lane].valid &&
          (i_llr[lane].column[POSITION_W-1:0] == '1 || i_llr[lane].last);
      read_context[lane] = context_of(i_llr[lane].job, i_llr[lane].extra);
    end
  end

  for (genvar writer = 0; writer < LLR_LANES; writer++) begin : g_writer
    for (genvar reader = 0; reader < LLR_LANES; reader++) begin : g_reader
      for (genvar slot = 0; slot < WORD_LLRS; slot++) begin : g_slot
        // each array is far below the macro size limit, but all of them in flops with
        // their context selects took several times the area of their macros
        bnc_ram_1r1w #(
            .DEPTH        (CONTEXTS),
            .WIDTH        ($bits(column_llrs_t)),
            .OUT_REG      (1'b0),
            .ALWAYS_MACROS(1'b1)
        ) u_ram (
            .i_clk  (i_clk),
            .i_we   (store[writer] && position[writer] == POSITION_W'(slot)),
            .i_waddr(contexts[writer]),
            .i_wdata(beat_r[writer].llr),
            .i_re   (read_enable[reader]),
            .i_raddr(read_context[reader]),
            .o_rdata(stored[writer][reader][slot])
        );
      end
    end
  end

  // lane of the last write to every buffer position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane1_wrote_r <= '0;
    end else begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        if (store[lane]) begin
          lane1_wrote_r[contexts[lane]][position[lane]] <= lane == 1;
        end
      end
    end
  end

  // The read of a group misses the columns written in the cycle it was issued, because a
  // read of the row being written returns the old row. Those columns are kept for a cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        written_r[lane].valid <= store[lane];
        written_r[lane].target <= contexts[lane];
        written_r[lane].position <= position[lane];
        written_r[lane].llr <= beat_r[lane].llr;
      end
    end
  end

  // words of a completed group, with the last cycle's and this beat's columns merged in
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      column_llrs_t [WORD_LLRS-1:0] group_columns;
      for (int slot = 0; slot < WORD_LLRS; slot++) begin
        group_columns[slot] = lane1_wrote_r[contexts[lane]][slot] ?
            stored[1][lane][slot] : stored[0][lane][slot];
      end
      for (int older = 0; older < LLR_LANES; older++) begin
        if (written_r[older].valid && written_r[older].target == contexts[lane]) begin
          group_columns[written_r[older].position] = written_r[older].llr;
        end
      end
      if (lane == 1 && store[0] && context0 == context1) begin
        group_columns[position[0]] = beat_r[0].llr;
      end
      group_columns[position[lane]] = beat_r[lane].llr;
      for (int row = 0; row < ROWS_MAX; row++) begin
        for (int slot = 0; slot < WORD_LLRS; slot++) begin
          gathered[lane][row][slot] = group_columns[slot][row];
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      beat_record[lane].valid = take[lane] && (store[lane] ? group_done[lane] : beat_r[lane].last);
      beat_record[lane].kind = store[lane] ? RECORD_GROUP : RECORD_DROPPED;
      beat_record[lane].job = beat_r[lane].job;
      beat_record[lane].extra = beat_r[lane].extra;
      beat_record[lane].user = state_out[lane].user;
      beat_record[lane].cw = state_out[lane].cw;
      beat_record[lane].bits = state_out[lane].bits;
      beat_record[lane].columns = state_out[lane].columns;
      beat_record[lane].words = state_out[lane].words;
      beat_record[lane].pages = state_out[lane].pages;
      beat_record[lane].group = beat_r[lane].column[COLUMN_W-1:POSITION_W];
      beat_record[lane].final_group = beat_r[lane].last;
      beat_record[lane].partial = state_out[lane].partial;
      beat_record[lane].rewritten = state_out[lane].rewritten;
      beat_record[lane].open = 1'b0;
      for (int row = 0; row < ROWS_MAX; row++) begin
        beat_record[lane].rows[row] = gathered[lane][row];
      end
    end
  end

  assign beat_push = beat_record[0].valid || beat_record[1].valid;

  // abort markers go in when no beat is in the stage
  always_comb begin
    abort_pick = '0;
    for (int job = NUM_JOBS - 1; job >= 0; job--) begin
      if (abort_pending_r[job]) begin
        abort_pick = job_t'(job);
      end
    end
  end

  assign abort_push = !beat_valid_r && abort_pending_r != '0 &&
      COUNT_W'(i_record_count) < COUNT_W'(RECORD_DEPTH);

  assign abort_context = context_of(abort_pick, 1'b0);

  always_comb begin
    abort_record = '0;
    abort_record.valid = 1'b1;
    abort_record.kind = RECORD_ABORT;
    abort_record.job = abort_pick;
    abort_record.user = open_r[abort_context].user;
    abort_record.cw = open_r[abort_context].cw;
    abort_record.pages = open_r[abort_context].pages;
    abort_record.open = open_r[abort_context].open && !open_r[abort_context].dropped;
  end

  // the per-codeword pass of the aborted job closes with it
  assign abort_extra = open_r[EXTRA_CONTEXT].open && open_r[EXTRA_CONTEXT].job == abort_pick;

  always_comb begin
    extra_abort_record = abort_record;
    extra_abort_record.valid = abort_extra;
    extra_abort_record.extra = 1'b1;
    extra_abort_record.user = open_r[EXTRA_CONTEXT].user;
    extra_abort_record.cw = open_r[EXTRA_CONTEXT].cw;
    extra_abort_record.pages = open_r[EXTRA_CONTEXT].pages;
    extra_abort_record.open = !open_r[EXTRA_CONTEXT].dropped;
  end

  assign push = beat_push || abort_push;
  assign o_record_valid = push;
  assign o_record = abort_push ? {extra_abort_record, abort_record} : beat_record;

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      o_charge_valid[lane] = opening[lane] && accepted[lane];
      o_charge_user[lane]  = lane == 0 ? user0 : user1;
      o_charge_pages[lane] = pages_r[lane];
    end
  end

  // state registers
  always_comb begin
    abort_pending_nxt = abort_pending_r;
    if (abort_push) begin
      abort_pending_nxt[abort_pick] = 1'b0;
    end
    if (i_abort_valid) begin
      abort_pending_nxt[i_abort_job] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      dead_r <= '0;
      abort_pending_r <= '0;
    end else begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        if (take[lane]) begin
          open_r[contexts[lane]] <= state_out[lane];
        end
      end
      if (abort_push) begin
        open_r[abort_context].open <= 1'b0;
        if (abort_extra) begin
          open_r[EXTRA_CONTEXT].open <= 1'b0;
        end
      end
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (!i_jobs[job].valid) begin
          dead_r[job] <= 1'b0;
        end
      end
      if (i_abort_valid) begin
        dead_r[i_abort_job] <= 1'b1;
      end
      abort_pending_r <= abort_pending_nxt;
    end
  end

  assign o_dead = dead_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(beat_push && abort_push));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      llr_ready_r == (abort_pending_r == '0 &&
      COUNT_W'(i_record_count) + COUNT_W'(beat_valid_r) < COUNT_W'(RECORD_DEPTH)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) llr_ready_port_r == llr_ready_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !push || COUNT_W'(i_record_count) < COUNT_W'(RECORD_DEPTH));

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_lane_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[lane] && !opening[lane] |-> beat_r[lane].column == state_in[lane].next &&
        beat_r[lane].cw == state_in[lane].cw);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        opening[lane] |-> beat_r[lane].column == '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[lane] && !opening[lane] |-> beat_r[lane].job == state_in[lane].job);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[lane] |-> beat_r[lane].columns != '0 && beat_r[lane].column < beat_r[lane].columns);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[lane] |-> beat_r[lane].last == (beat_r[lane].column == beat_r[lane].columns - 1'b1));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        store[lane] && group_done[lane] |-> $past(
        {read_enable[lane], read_context[lane]}
    ) == {1'b1, contexts[lane]});
  end

endmodule
