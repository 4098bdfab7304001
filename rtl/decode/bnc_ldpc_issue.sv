module bnc_ldpc_issue
  import bnc_pkg::*;
  import bnc_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_start_valid,
    output logic                    o_start_ready,
    input  logic [      BANK_W-1:0] i_start_bank,
    input  logic [      CODE_W-1:0] i_start_code,
    input  logic [CIRCULANTS_W-1:0] i_start_circulants,
    input  logic [      ITER_W-1:0] i_start_max_iterations,
    input  logic [      LIFT_W-1:0] i_start_lift,

    output logic                     o_table_read,
    output logic       [ CODE_W-1:0] o_table_code,
    output logic       [INDEX_W-1:0] o_table_index,
    input  circulant_t               i_table_circulant,

    output logic   o_issue_valid,
    output issue_t o_issue,

    input logic                   i_queue_pop,
    input logic                   i_layer_pop,
    input logic                   i_clear_valid,
    input logic                   i_clear_context,
    input logic [COLUMN_ID_W-1:0] i_clear_column,
    input logic                   i_retire_valid,
    input logic                   i_retire_context,
    input logic                   i_decision_valid,
    input logic                   i_decision_context,
    input logic                   i_decision_final,
    input logic [     ITER_W-1:0] i_decision_iteration,

    input logic [BANKS-1:0] i_bank_aborted,

    output logic [CONTEXTS-1:0][BANK_W-1:0] o_context_bank,
    output logic [CONTEXTS-1:0][LIFT_W-1:0] o_context_lift,
    output logic [CONTEXTS-1:0][ITER_W-1:0] o_context_max_iterations,
    output logic [CONTEXTS-1:0]             o_context_stopping,
    output logic [CONTEXTS-1:0][ITER_W-1:0] o_context_stop_iteration,
    output logic [CONTEXTS-1:0]             o_context_aborted,

    output logic                      o_finish_valid,
    output logic                      o_finish_context,
    output logic [        BANK_W-1:0] o_finish_bank,
    output logic [        ITER_W-1:0] o_finish_iterations,
    output logic                      o_finish_dropped,
    output logic [LAYER_CREDIT_W-1:0] o_layer_credit
);

  localparam int FETCH_DEPTH = 4;
  localparam int FETCH_PTR_W = 2;
  localparam int FETCH_COUNT_W = 3;
  localparam int INFLIGHT_W = 8;
  localparam int CREDIT_W = QUEUE_W + 1;

  typedef struct packed {
    circulant_t         circulant;
    logic [INDEX_W-1:0] index;
    logic [ITER_W-1:0]  iteration;
  } fetched_t;

  // context registers
  logic     [      CONTEXTS-1:0]                    active_r;
  logic     [      CONTEXTS-1:0][       BANK_W-1:0] bank_r;
  logic     [      CONTEXTS-1:0][       CODE_W-1:0] code_r;
  logic     [      CONTEXTS-1:0][ CIRCULANTS_W-1:0] circulants_r;
  logic     [      CONTEXTS-1:0][       ITER_W-1:0] max_iterations_r;
  logic     [      CONTEXTS-1:0][       LIFT_W-1:0] lift_r;
  logic     [      CONTEXTS-1:0][      INDEX_W-1:0] fetch_index_r;
  logic     [      CONTEXTS-1:0][       ITER_W-1:0] fetch_iteration_r;
  logic     [      CONTEXTS-1:0]                    fetch_done_r;
  logic     [      CONTEXTS-1:0][  BG_COLS_MAX-1:0] dirty_r;
  logic     [      CONTEXTS-1:0]                    stopping_r;
  logic     [      CONTEXTS-1:0][       ITER_W-1:0] stop_iteration_r;
  logic     [      CONTEXTS-1:0][   INFLIGHT_W-1:0] inflight_r;

  // fetch queues
  fetched_t                                         entries_r           [CONTEXTS][FETCH_DEPTH];
  logic     [      CONTEXTS-1:0][  FETCH_PTR_W-1:0] read_ptr_r;
  logic     [      CONTEXTS-1:0][  FETCH_PTR_W-1:0] write_ptr_r;
  logic     [      CONTEXTS-1:0][FETCH_COUNT_W-1:0] count_r;
  logic                                             pending_r;
  logic                                             pending_context_r;
  logic     [       INDEX_W-1:0]                    pending_index_r;
  logic     [        ITER_W-1:0]                    pending_iteration_r;

  // layer in progress
  logic                                             current_r;
  logic                                             layer_open_r;
  logic     [    POSITION_W-1:0]                    position_r;
  logic     [      ROW_ID_W-1:0]                    layer_row_r;
  logic     [        ITER_W-1:0]                    layer_iteration_r;
  logic     [      CREDIT_W-1:0]                    queue_credit_r;
  logic     [LAYER_CREDIT_W-1:0]                    layer_credit_r;

  logic     [      CONTEXTS-1:0]                    aborted;
  logic     [      CONTEXTS-1:0]                    halted;
  logic     [      CONTEXTS-1:0]                    fetch_request;
  logic     [      CONTEXTS-1:0]                    fetch_grant;
  logic     [      CONTEXTS-1:0][FETCH_COUNT_W-1:0] fetch_load;
  fetched_t [      CONTEXTS-1:0]                    head;
  fetched_t [      CONTEXTS-1:0]                    next;
  logic     [      CONTEXTS-1:0]                    head_end;
  logic     [      CONTEXTS-1:0]                    head_last;
  logic     [      CONTEXTS-1:0]                    head_ready;
  logic     [      CONTEXTS-1:0]                    head_clean;
  logic     [      CONTEXTS-1:0]                    start_ok;
  logic                                             credit_ok;
  logic                                             layer_credit_ok;
  logic                                             issue;
  logic                                             issue_void;
  logic                                             select;
  logic     [      CONTEXTS-1:0]                    pop;
  logic                                             start;
  logic                                             start_context;
  logic     [      CONTEXTS-1:0]                    finish_ready;
  logic                                             finish;
  logic                                             finish_context;

  assign aborted[0] = active_r[0] && i_bank_aborted[bank_r[0]];
  assign aborted[1] = active_r[1] && i_bank_aborted[bank_r[1]];
  assign halted = stopping_r | aborted;

  // context start
  assign o_start_ready = i_rst_n && !(&active_r);
  assign start = i_start_valid && o_start_ready;
  assign start_context = active_r[0];

  // circulant fetch, one table read per cycle for the emptier queue
  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      fetch_load[ctx] = count_r[ctx] + FETCH_COUNT_W'(pending_r && pending_context_r == 1'(ctx));
      fetch_request[ctx] = active_r[ctx] && !fetch_done_r[ctx] && !halted[ctx] &&
          fetch_load[ctx] < FETCH_COUNT_W'(FETCH_DEPTH);
    end
    fetch_grant = '0;
    if (&fetch_request) begin
      if (fetch_load[0] == fetch_load[1]) begin
        fetch_grant[current_r] = 1'b1;
      end else if (fetch_load[0] < fetch_load[1]) begin
        fetch_grant[0] = 1'b1;
      end else begin
        fetch_grant[1] = 1'b1;
      end
    end else begin
      fetch_grant = fetch_request;
    end
  end

  assign o_table_read  = |fetch_grant;
  assign o_table_code  = fetch_grant[1] ? code_r[1] : code_r[0];
  assign o_table_index = fetch_grant[1] ? fetch_index_r[1] : fetch_index_r[0];

  // queue heads
  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      head[ctx] = entries_r[ctx][read_ptr_r[ctx]];
      next[ctx] = entries_r[ctx][read_ptr_r[ctx]+FETCH_PTR_W'(1)];
      head_end[ctx] = CIRCULANTS_W'(head[ctx].index) == circulants_r[ctx] - 1'b1;
      head_ready[ctx] = count_r[ctx] != '0 && (head_end[ctx] || count_r[ctx] > FETCH_COUNT_W'(1));
      head_last[ctx] = head_end[ctx] || next[ctx].circulant.row != head[ctx].circulant.row;
      head_clean[ctx] = !dirty_r[ctx][head[ctx].circulant.column];
    end
  end

  assign credit_ok = queue_credit_r < CREDIT_W'(QUEUE_DEPTH);
  assign layer_credit_ok = layer_credit_r < LAYER_CREDIT_W'(LAYER_DEPTH);

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      start_ok[ctx] = active_r[ctx] && !halted[ctx] && head_ready[ctx] && head_clean[ctx] && credit_ok &&
          layer_credit_ok;
    end
  end

  // issue select: finish an open row, otherwise alternate between contexts
  always_comb begin
    issue = 1'b0;
    issue_void = 1'b0;
    select = current_r;
    if (layer_open_r) begin
      if (halted[current_r]) begin
        issue = credit_ok;
        issue_void = 1'b1;
      end else begin
        issue = head_ready[current_r] && head_clean[current_r] && credit_ok;
      end
    end else if (start_ok[!current_r]) begin
      issue  = 1'b1;
      select = !current_r;
    end else if (start_ok[current_r]) begin
      issue = 1'b1;
    end
  end

  assign pop[0] = issue && !issue_void && select == 1'b0;
  assign pop[1] = issue && !issue_void && select == 1'b1;

  // context finish, one per cycle
  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      finish_ready[ctx] = active_r[ctx] && halted[ctx] && inflight_r[ctx] == '0 &&
          !(pending_r && pending_context_r == 1'(ctx)) && !(layer_open_r && current_r == 1'(ctx));
    end
  end

  assign finish = |finish_ready;
  assign finish_context = !finish_ready[0];

  // context state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      fetch_done_r <= '0;
      dirty_r <= '0;
      stopping_r <= '0;
      inflight_r <= '0;
      fetch_index_r <= '0;
      fetch_iteration_r <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (fetch_grant[ctx]) begin
          if (CIRCULANTS_W'(fetch_index_r[ctx]) == circulants_r[ctx] - 1'b1) begin
            fetch_index_r[ctx] <= '0;
            fetch_iteration_r[ctx] <= fetch_iteration_r[ctx] + 1'b1;
            fetch_done_r[ctx] <= fetch_iteration_r[ctx] + 1'b1 == max_iterations_r[ctx];
          end else begin
            fetch_index_r[ctx] <= fetch_index_r[ctx] + 1'b1;
          end
        end

        if (i_clear_valid && i_clear_context == 1'(ctx)) begin
          dirty_r[ctx][i_clear_column] <= 1'b0;
        end
        if (pop[ctx]) begin
          dirty_r[ctx][head[ctx].circulant.column] <= 1'b1;
        end

        if (i_decision_valid && i_decision_context == 1'(ctx) && i_decision_final) begin
          stopping_r[ctx] <= 1'b1;
        end

        inflight_r[ctx] <= inflight_r[ctx] +
            INFLIGHT_W'(issue && select == 1'(ctx)) - INFLIGHT_W'(i_retire_valid && i_retire_context == 1'(ctx));

        if (finish && finish_context == 1'(ctx)) begin
          active_r[ctx] <= 1'b0;
        end

        if (start && start_context == 1'(ctx)) begin
          active_r[ctx] <= 1'b1;
          fetch_index_r[ctx] <= '0;
          fetch_iteration_r[ctx] <= '0;
          fetch_done_r[ctx] <= 1'b0;
          dirty_r[ctx] <= '0;
          stopping_r[ctx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (i_decision_valid && i_decision_context == 1'(ctx) && i_decision_final) begin
        stop_iteration_r[ctx] <= i_decision_iteration;
      end
      if (start && start_context == 1'(ctx)) begin
        bank_r[ctx] <= i_start_bank;
        code_r[ctx] <= i_start_code;
        circulants_r[ctx] <= i_start_circulants;
        max_iterations_r[ctx] <= i_start_max_iterations;
        lift_r[ctx] <= i_start_lift;
      end
    end
  end

  // fetch queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r <= '0;
      write_ptr_r <= '0;
      count_r <= '0;
      pending_r <= 1'b0;
    end else begin
      pending_r <= |fetch_grant;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (start && start_context == 1'(ctx)) begin
          read_ptr_r[ctx] <= '0;
          write_ptr_r[ctx] <= '0;
          count_r[ctx] <= '0;
        end else begin
          if (pending_r && pending_context_r == 1'(ctx)) begin
            write_ptr_r[ctx] <= write_ptr_r[ctx] + 1'b1;
          end
          if (pop[ctx]) begin
            read_ptr_r[ctx] <= read_ptr_r[ctx] + 1'b1;
          end
          count_r[ctx] <= count_r[ctx] + FETCH_COUNT_W'(pending_r && pending_context_r == 1'(ctx)) -
              FETCH_COUNT_W'(pop[ctx]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pending_context_r <= fetch_grant[1];
    pending_index_r <= o_table_index;
    pending_iteration_r <= fetch_grant[1] ? fetch_iteration_r[1] : fetch_iteration_r[0];
    if (pending_r) begin
      entries_r[pending_context_r][write_ptr_r[pending_context_r]] <= '{
          circulant: i_table_circulant,
          index: pending_index_r,
          iteration: pending_iteration_r
      };
    end
  end

  // row state and credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= 1'b0;
      layer_open_r <= 1'b0;
      position_r <= '0;
      queue_credit_r <= '0;
      layer_credit_r <= '0;
    end else begin
      if (issue) begin
        current_r <= select;
        layer_open_r <= !(issue_void || head_last[select]);
        position_r <= (issue_void || head_last[select]) ? '0 : position_r + 1'b1;
      end
      queue_credit_r <= queue_credit_r + CREDIT_W'(issue) - CREDIT_W'(i_queue_pop);
      layer_credit_r <= layer_credit_r + LAYER_CREDIT_W'(issue && !layer_open_r) -
          LAYER_CREDIT_W'(i_layer_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && !layer_open_r) begin
      layer_row_r <= head[select].circulant.row;
      layer_iteration_r <= head[select].iteration;
    end
  end

  // issued circulant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_issue_valid <= 1'b0;
    end else begin
      o_issue_valid <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_issue.context_id <= select;
      o_issue.first <= !layer_open_r;
      o_issue.position <= position_r;
      if (issue_void) begin
        o_issue.last <= 1'b1;
        o_issue.iteration_end <= 1'b0;
        o_issue.void_entry <= 1'b1;
        o_issue.iteration <= layer_iteration_r;
        o_issue.row <= layer_row_r;
        o_issue.column <= '0;
        o_issue.shift <= '0;
        o_issue.index <= '0;
      end else begin
        o_issue.last <= head_last[select];
        o_issue.iteration_end <= head_end[select];
        o_issue.void_entry <= 1'b0;
        o_issue.iteration <= head[select].iteration;
        o_issue.row <= head[select].circulant.row;
        o_issue.column <= head[select].circulant.column;
        o_issue.shift <= head[select].circulant.shift;
        o_issue.index <= head[select].index;
      end
    end
  end

  // context finish
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_finish_valid <= 1'b0;
    end else begin
      o_finish_valid <= finish;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      o_finish_context <= finish_context;
      o_finish_bank <= bank_r[finish_context];
      o_finish_dropped <= aborted[finish_context];
      o_finish_iterations <= aborted[finish_context] ? '0 : stop_iteration_r[finish_context] + 1'b1;
    end
  end

  assign o_context_bank = bank_r;
  assign o_context_lift = lift_r;
  assign o_context_max_iterations = max_iterations_r;
  assign o_context_stopping = stopping_r;
  assign o_context_stop_iteration = stop_iteration_r;
  assign o_context_aborted = aborted;
  assign o_layer_credit = layer_credit_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r |-> count_r[pending_context_r] < FETCH_COUNT_W'(FETCH_DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_credit_r <= CREDIT_W'(QUEUE_DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      layer_credit_r <= LAYER_CREDIT_W'(LAYER_DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> inflight_r[i_retire_context] != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      layer_open_r |-> active_r[current_r] && inflight_r[current_r] != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop[0] |-> head[0].circulant.column < COLUMN_ID_W'(BG_COLS_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop[1] |-> head[1].circulant.column < COLUMN_ID_W'(BG_COLS_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decision_valid |-> active_r[i_decision_context] && !stopping_r[i_decision_context]);


  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid |-> dirty_r[i_clear_context][i_clear_column]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !finish || finish_context != start_context);

endmodule
