module bnc_rr_flush
  import bnc_pkg::*;
  import bnc_rr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_record_valid,
    output logic o_record_ready,
    input beat_record_t i_record,
    input logic [$clog2(ROWS_MAX+1)-1:0] i_stage_count,
    input page_t [ROWS_MAX-1:0] i_stage_pages,
    output logic [$clog2(ROWS_MAX+1)-1:0] o_take_count,
    output job_t o_take_job,
    output logic o_release_valid,
    output user_t o_release_user,
    output logic [PAGE_COUNT_W-1:0] o_release_pages,
    output logic o_scan_valid,
    output job_t o_scan_job,
    output user_t o_scan_user,
    output logic [LLR_BANKS-1:0] o_write,
    output bank_addr_t [LLR_BANKS-1:0] o_write_addr,
    output llr_word_t [LLR_BANKS-1:0] o_write_data,
    output logic o_link_valid,
    output page_t o_link_page,
    output page_t o_link_next,
    output logic o_entry_valid,
    output cw_t o_entry_cw,
    output cw_entry_t o_entry,
    output logic o_cw_ready_valid,
    output cw_ready_t o_cw_ready,
    output logic o_discard_valid,
    input logic i_discard_ready,
    output discard_cmd_t o_discard,
    input logic [LLR_PAGES-1:0] i_owner_valid,
    input job_t [LLR_PAGES-1:0] i_owner_job
);

  localparam int STAGE_COUNT_W = $clog2(ROWS_MAX + 1);

  typedef logic [STAGE_COUNT_W-1:0] stage_count_t;
  typedef logic [CW_WORD_W-1:0] cw_word_t;

  typedef struct packed {
    logic                  active;
    logic                  first;
    logic                  crossing;
    logic                  shared_next;
    logic                  fresh;
    logic                  end_link;
    logic [LLR_BANK_W-1:0] bank;
    logic [LINE_W-1:0]     line;
  } row_plan_t;

  typedef struct packed {
    logic                  write;
    logic [LLR_BANK_W-1:0] bank;
    bank_addr_t            addr;
    logic                  link;
    page_t                 link_page;
    page_t                 link_next;
  } row_work_t;

  // record selection, lane 0 then lane 1 of each queued beat
  logic select_r;
  group_record_t record;
  logic record_present;
  logic record_last;
  logic plan_advance;

  // plan stage
  logic plan_valid_r;
  group_record_t plan_r;
  row_plan_t [ROWS_MAX-1:0] plan_rows_r;
  row_plan_t [ROWS_MAX-1:0] plan_rows;
  cw_word_t [ROWS_MAX-1:0] row_base;
  cw_word_t [ROWS_MAX-1:0] word_index;
  logic rotate;

  // page stage
  page_t [CONTEXTS-1:0][ROWS_MAX-1:0] start_page_r;
  page_t [CONTEXTS-1:0][ROWS_MAX-1:0] current_page_r;
  logic [CONTEXTS-1:0][PAGE_COUNT_W-1:0] taken_r;
  logic [CONTEXTS-1:0] active_r;
  context_t plan_context;
  context_t work_context;
  logic [ROWS_MAX:0][STAGE_COUNT_W-1:0] fresh_before;
  page_t [ROWS_MAX-1:0] row_page;
  row_work_t [ROWS_MAX-1:0] row_work;
  stage_count_t take_count;
  logic pages_ready;
  logic page_advance;
  logic [PAGE_COUNT_W-1:0] taken_after;
  logic [PAGE_COUNT_W-1:0] remainder;

  // write stage
  logic work_valid_r;
  group_record_t work_r;
  row_work_t [ROWS_MAX-1:0] work_row_r;
  logic [PAGE_COUNT_W-1:0] work_remainder_r;
  logic [ROWS_MAX-1:0] write_pending_r;
  logic [ROWS_MAX-1:0] link_pending_r;
  logic [ROWS_MAX-1:0] write_now;
  logic [ROWS_MAX-1:0] link_now;
  logic work_done;

  logic report_valid_r;
  cw_ready_t report_r;

  // record selection
  assign record = i_record[select_r];
  assign record_present = i_record_valid && record.valid;
  assign record_last = select_r || !i_record[1].valid;
  assign plan_advance = !plan_valid_r || page_advance;
  assign o_record_ready = i_rst_n && plan_advance && record_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= 1'b0;
    end else if (i_record_valid && plan_advance) begin
      select_r <= record_last ? 1'b0 : 1'b1;
    end
  end

  // word placement of every row
  assign rotate = !record.words[0] && record.words >= WORDS_W'(LLR_BANKS);

  always_comb begin
    for (int row = 0; row < ROWS_MAX; row++) begin
      logic [LLR_BANK_W-1:0] row_rotation;
      row_base[row] = cw_word_t'(row) * cw_word_t'(record.words);
      word_index[row] = row_base[row] + cw_word_t'(record.group);
      plan_rows[row].active = record.kind == RECORD_GROUP && row < int'(record.bits);
      plan_rows[row].first = record.group == '0;
      plan_rows[row].crossing = record.group != '0 && word_index[row][4:0] == '0;
      plan_rows[row].shared_next = row < int'(record.bits) - 1 &&
          WORDS_W'(record.words - WORDS_W'(record.group)) < WORDS_W'(PAGE_WORDS);
      if (row == 0) begin
        plan_rows[row].fresh = plan_rows[row].first;
      end else begin
        plan_rows[row].fresh = plan_rows[row].first &&
            word_index[row][CW_WORD_W-1:5] != word_index[row-1][CW_WORD_W-1:5];
      end
      if (plan_rows[row].crossing && !plan_rows[row].shared_next) begin
        plan_rows[row].fresh = 1'b1;
      end
      plan_rows[row].end_link = WORDS_W'(record.group) == record.words - 1'b1 &&
          row < int'(record.bits) - 1 && word_index[row][4:0] == 5'h1F;
      row_rotation = '0;
      if (rotate) begin
        row_rotation = (word_index[row] & ~cw_word_t'(LLR_BANKS - 1)) < row_base[row] ?
            LLR_BANK_W'(row - 1) : LLR_BANK_W'(row);
      end
      plan_rows[row].bank = word_index[row][LLR_BANK_W-1:0] + row_rotation;
      plan_rows[row].line = word_index[row][LLR_BANK_W+:LINE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_valid_r <= 1'b0;
    end else if (plan_advance) begin
      plan_valid_r <= record_present;
    end
  end

  always_ff @(posedge i_clk) begin
    if (plan_advance && record_present) begin
      plan_r <= record;
      plan_rows_r <= plan_rows;
    end
  end

  // page of every row
  assign plan_context = context_of(plan_r.job, plan_r.extra);
  assign work_context = context_of(work_r.job, work_r.extra);

  always_comb begin
    stage_count_t running;
    running = '0;
    for (int row = 0; row < ROWS_MAX; row++) begin
      fresh_before[row] = running;
      running = running + stage_count_t'(plan_rows_r[row].active && plan_rows_r[row].fresh);
    end
    fresh_before[ROWS_MAX] = running;
    take_count = running;
  end

  always_comb begin
    for (int row = 0; row < ROWS_MAX; row++) begin
      row_page[row] = current_page_r[plan_context][row];
      if (plan_rows_r[row].first) begin
        row_page[row] = i_stage_pages[3'(fresh_before[row+1]-1'b1)];
      end else if (plan_rows_r[row].crossing) begin
        row_page[row] = plan_rows_r[row].fresh ? i_stage_pages[3'(fresh_before[row])] :
            start_page_r[plan_context][(row+1)%ROWS_MAX];
      end
    end
    for (int row = 0; row < ROWS_MAX; row++) begin
      row_work[row].write = plan_rows_r[row].active;
      row_work[row].bank = plan_rows_r[row].bank;
      row_work[row].addr = {row_page[row], plan_rows_r[row].line};
      row_work[row].link = plan_rows_r[row].active &&
          (plan_rows_r[row].crossing || plan_rows_r[row].end_link);
      row_work[row].link_page = plan_rows_r[row].crossing ?
          current_page_r[plan_context][row] : row_page[row];
      row_work[row].link_next = row_page[row];
      if (plan_rows_r[row].end_link) begin
        row_work[row].link_next = plan_rows_r[row].first ? row_page[(row+1)%ROWS_MAX] :
            start_page_r[plan_context][(row+1)%ROWS_MAX];
      end
    end
  end

  assign pages_ready = take_count <= i_stage_count;
  assign page_advance = plan_valid_r && pages_ready && (!work_valid_r || work_done);
  assign o_take_count = page_advance ? take_count : '0;
  assign o_take_job = plan_r.job;
  assign taken_after = (plan_rows_r[0].first ? '0 : taken_r[plan_context]) +
      PAGE_COUNT_W'(take_count);
  assign remainder = !plan_r.open ? '0 :
      active_r[plan_context] ? plan_r.pages - taken_r[plan_context] : plan_r.pages;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
    end else if (page_advance) begin
      if (plan_r.kind == RECORD_GROUP) begin
        active_r[plan_context] <= !plan_r.final_group;
      end else if (plan_r.kind == RECORD_ABORT) begin
        active_r[plan_context] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else if (page_advance && plan_r.kind == RECORD_GROUP) begin
      taken_r[plan_context] <= taken_after;
    end
  end

  always_ff @(posedge i_clk) begin
    if (page_advance && plan_r.kind == RECORD_GROUP) begin
      for (int row = 0; row < ROWS_MAX; row++) begin
        if (plan_rows_r[row].active) begin
          current_page_r[plan_context][row] <= row_page[row];
          if (plan_rows_r[row].first) begin
            start_page_r[plan_context][row] <= row_page[row];
          end
        end
      end
    end
  end

  // word and link writes, banks and the link port one access per cycle
  always_comb begin
    write_now = '0;
    link_now  = '0;
    for (int row = 0; row < ROWS_MAX; row++) begin
      logic blocked;
      blocked = 1'b0;
      for (int earlier = 0; earlier < row; earlier++) begin
        if (write_pending_r[earlier] && work_row_r[earlier].bank == work_row_r[row].bank) begin
          blocked = 1'b1;
        end
      end
      write_now[row] = work_valid_r && write_pending_r[row] && !blocked;
    end
    for (int row = ROWS_MAX - 1; row >= 0; row--) begin
      if (work_valid_r && link_pending_r[row]) begin
        link_now = '0;
        link_now[row] = 1'b1;
      end
    end
  end

  // the last group of a rewritten codeword also waits for room in the discard queue
  logic discard;

  assign discard = work_r.kind == RECORD_GROUP && work_r.final_group && work_r.rewritten;
  assign work_done = work_valid_r && (write_pending_r & ~write_now) == '0 &&
      (link_pending_r & ~link_now) == '0 && (!discard || i_discard_ready);

  always_comb begin
    o_write = '0;
    o_write_addr = '0;
    o_write_data = '0;
    for (int row = 0; row < ROWS_MAX; row++) begin
      if (write_now[row]) begin
        o_write[work_row_r[row].bank] = 1'b1;
        o_write_addr[work_row_r[row].bank] = work_row_r[row].addr;
        o_write_data[work_row_r[row].bank] = work_r.rows[row];
      end
    end
    o_link_valid = link_now != '0;
    o_link_page  = '0;
    o_link_next  = '0;
    for (int row = 0; row < ROWS_MAX; row++) begin
      if (link_now[row]) begin
        o_link_page = work_row_r[row].link_page;
        o_link_next = work_row_r[row].link_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_valid_r <= 1'b0;
      write_pending_r <= '0;
      link_pending_r <= '0;
    end else if (page_advance) begin
      work_valid_r <= 1'b1;
      for (int row = 0; row < ROWS_MAX; row++) begin
        write_pending_r[row] <= row_work[row].write;
        link_pending_r[row]  <= row_work[row].link;
      end
    end else begin
      if (work_done) begin
        work_valid_r <= 1'b0;
      end
      write_pending_r <= write_pending_r & ~write_now;
      link_pending_r  <= link_pending_r & ~link_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (page_advance) begin
      work_r <= plan_r;
      work_row_r <= row_work;
      work_remainder_r <= remainder;
    end
  end

  // completion of a record
  assign o_entry_valid = work_done && work_r.kind == RECORD_GROUP && work_r.final_group;
  assign o_entry_cw = work_r.cw;
  assign o_entry.job = work_r.job;
  assign o_entry.head = start_page_r[work_context][0];
  assign o_entry.columns = work_r.columns;

  assign o_release_valid = work_done && work_r.kind == RECORD_ABORT && work_remainder_r != '0;
  assign o_release_user = work_r.user;
  assign o_release_pages = work_remainder_r;
  assign o_scan_valid = work_done && work_r.kind == RECORD_ABORT && !work_r.extra;
  assign o_scan_job = work_r.job;
  assign o_scan_user = work_r.user;

  assign o_discard_valid = work_done && discard;
  assign o_discard = '{cw: work_r.cw, job: work_r.job, user: work_r.user, bits: work_r.bits};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= 1'b0;
    end else begin
      report_valid_r <= work_done && (work_r.kind == RECORD_DROPPED ||
          (work_r.kind == RECORD_GROUP && work_r.final_group));
    end
  end

  always_ff @(posedge i_clk) begin
    if (work_done) begin
      report_r.cw <= work_r.cw;
      report_r.job <= work_r.job;
      report_r.extra <= work_r.extra;
      report_r.dropped <= work_r.kind == RECORD_DROPPED || discard;
      report_r.rewritten <= work_r.rewritten;
      report_r.partial <= work_r.kind == RECORD_GROUP && work_r.partial;
    end
  end

  assign o_cw_ready_valid = report_valid_r;

  logic unused_work;
  assign unused_work = ^{work_r.valid, work_r.words, work_r.group, work_r.open,
      work_r.pages};
  assign o_cw_ready = report_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      page_advance && plan_r.kind == RECORD_GROUP && plan_r.final_group |->
      taken_after == plan_r.pages);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      page_advance && plan_r.kind == RECORD_GROUP && !plan_rows_r[0].first |->
      active_r[plan_context]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      page_advance && plan_r.kind == RECORD_GROUP && plan_rows_r[0].first |->
      !active_r[plan_context]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      page_advance && plan_r.kind == RECORD_GROUP |-> taken_after <= plan_r.pages);

  // the memory never holds a write back, so a pending record makes progress every cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      work_valid_r && write_pending_r != '0 |-> write_now != '0);

  for (genvar row = 0; row < ROWS_MAX; row++) begin : g_owner_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_now[row] |-> i_owner_valid[work_row_r[row].addr[BANK_ADDR_W-1:LINE_W]] &&
        i_owner_job[work_row_r[row].addr[BANK_ADDR_W-1:LINE_W]] == work_r.job);
  end

endmodule
