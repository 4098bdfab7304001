module bnc_ldpc_core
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

    output logic                      o_decode_re,
    output logic    [     BANK_W-1:0] o_decode_rbank,
    output logic    [COLUMN_ID_W-1:0] o_decode_rcolumn,
    input  column_t                   i_decode_rdata,
    output logic                      o_decode_we,
    output logic    [     BANK_W-1:0] o_decode_wbank,
    output logic    [COLUMN_ID_W-1:0] o_decode_wcolumn,
    output column_t                   o_decode_wdata,

    input logic [BANKS-1:0] i_bank_aborted,

    output logic              o_finish_valid,
    output logic [BANK_W-1:0] o_finish_bank,
    output logic [ITER_W-1:0] o_finish_iterations,
    output logic              o_finish_dropped
);

  localparam int READ_STAGES = 7;

  typedef struct packed {
    logic [LANES-1:0]                 parity;
    logic [LANES-1:0]                 sign_product;
    logic [LANES-1:0][POSITION_W-1:0] position;
    logic [LANES-1:0][MAG_W-1:0]      min2;
    logic [LANES-1:0][MAG_W-1:0]      min1;
  } running_t;

  typedef struct packed {
    logic              context_id;
    logic              last;
    logic              iteration_end;
    logic [ITER_W-1:0] iteration;
  } write_head_t;

  typedef struct packed {
    logic                   context_id;
    logic                   void_entry;
    logic [ITER_W-1:0]      iteration;
    logic [COLUMN_ID_W-1:0] column;
    logic [INDEX_W-1:0]     index;
  } write_tail_t;

  // floor(3 m / 4) as m - ceil(m / 4)
  function automatic logic [MAG_W-1:0] normalize(input logic [MAG_W-1:0] magnitude);
    logic [MAG_W-1:0] quarter;
    quarter = MAG_W'(({1'b0, magnitude} + (MAG_W + 1)'(3)) >> 2);
    return magnitude - quarter;
  endfunction

  // issue and context control
  logic issue_valid;
  issue_t issue;
  logic queue_pop;
  logic layer_start;
  logic clear_valid;
  logic retire_valid;
  logic decision_valid;
  logic decision_context;
  logic decision_final;
  logic [ITER_W-1:0] decision_iteration;
  logic [CONTEXTS-1:0][BANK_W-1:0] context_bank;
  logic [CONTEXTS-1:0][LIFT_W-1:0] context_lift;
  logic [CONTEXTS-1:0][ITER_W-1:0] context_max_iterations;
  logic [CONTEXTS-1:0] context_stopping;
  logic [CONTEXTS-1:0][ITER_W-1:0] context_stop_iteration;
  logic [CONTEXTS-1:0] context_aborted;
  logic finish_context;
  logic [LAYER_CREDIT_W-1:0] layer_credit;

  // read side
  logic [READ_STAGES-1:1] read_valid_r;
  issue_t read_stage_r[READ_STAGES-1:1];
  column_t shifted;
  logic check_read;
  logic [CHECK_ADDR_W-1:0] check_raddr;
  check_state_t check_rdata;
  logic [LANES-1:0][POSITION_W-1:0] old_position_r;
  logic [LANES-1:0][MAG_W-1:0] old_mag1_r;
  logic [LANES-1:0][MAG_W-1:0] old_mag2_r;
  logic [LANES-1:0] sign_rdata;
  logic [LANES-1:0] sign_r;
  column_t q_r;
  column_t q_nxt;
  logic [LANES-1:0] hard_r;
  running_t running_r;
  running_t running_nxt;
  running_t final_r;
  check_state_t check_wdata;
  logic check_write;
  logic [CONTEXTS-1:0][1:0] unsatisfied_r;
  logic [QUEUE_W-1:0] queue_write_ptr_r;
  queue_entry_t queue_wdata;
  layer_t layer_push;
  logic layer_push_ready;
  logic layer_pop_valid;
  layer_t layer_head;
  logic [$clog2(LAYER_DEPTH+1)-1:0] layer_count;

  // write side
  logic write_open_r;
  logic write_context_r;
  logic [POSITION_W-1:0] write_degree_r;
  logic [ITER_W-1:0] write_iteration_r;
  logic write_iteration_end_r;
  logic [POSITION_W-1:0] write_count_r;
  logic write_context;
  logic [POSITION_W-1:0] write_degree;
  logic [POSITION_W-1:0] write_count;
  logic [ITER_W-1:0] write_iteration;
  logic write_iteration_end;
  logic [QUEUE_W-1:0] queue_read_ptr_r;
  queue_entry_t queue_rdata;
  logic write_valid;
  write_head_t write_entry;
  logic [5:1] write_valid_r;
  write_head_t write_stage1_r;
  logic write_first_r;
  write_head_t write_stage2_r;
  write_head_t write_stage3_r;
  write_tail_t write_tail3_r;
  write_tail_t write_tail4_r;
  write_tail_t write_tail5_r;
  logic [LANES-1:0] hard_new;
  queue_entry_t entry_r;
  check_state_t new_state_r;
  column_t updated;
  column_t updated_r;
  logic [LANES-1:0] message_sign;
  logic [LANES-1:0] message_sign3_r;
  logic [LANES-1:0] message_sign4_r;
  logic [LANES-1:0] message_sign5_r;
  logic changed;
  logic changed_r;
  logic [SHIFT_W-1:0] unshift;
  logic [SHIFT_W-1:0] unshift_r;
  logic [CONTEXTS-1:0] changed_acc_r;
  logic discard;
  column_t written;

  bnc_ldpc_issue u_issue (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_start_valid           (i_start_valid),
      .o_start_ready           (o_start_ready),
      .i_start_bank            (i_start_bank),
      .i_start_code            (i_start_code),
      .i_start_circulants      (i_start_circulants),
      .i_start_max_iterations  (i_start_max_iterations),
      .i_start_lift            (i_start_lift),
      .o_table_read            (o_table_read),
      .o_table_code            (o_table_code),
      .o_table_index           (o_table_index),
      .i_table_circulant       (i_table_circulant),
      .o_issue_valid           (issue_valid),
      .o_issue                 (issue),
      .i_queue_pop             (queue_pop),
      .i_layer_pop             (layer_start),
      .i_clear_valid           (clear_valid),
      .i_clear_context         (write_tail5_r.context_id),
      .i_clear_column          (write_tail5_r.column),
      .i_retire_valid          (retire_valid),
      .i_retire_context        (write_tail5_r.context_id),
      .i_decision_valid        (decision_valid),
      .i_decision_context      (decision_context),
      .i_decision_final        (decision_final),
      .i_decision_iteration    (decision_iteration),
      .i_bank_aborted          (i_bank_aborted),
      .o_context_bank          (context_bank),
      .o_context_lift          (context_lift),
      .o_context_max_iterations(context_max_iterations),
      .o_context_stopping      (context_stopping),
      .o_context_stop_iteration(context_stop_iteration),
      .o_context_aborted       (context_aborted),
      .o_finish_valid          (o_finish_valid),
      .o_finish_context        (finish_context),
      .o_finish_bank           (o_finish_bank),
      .o_finish_iterations     (o_finish_iterations),
      .o_finish_dropped        (o_finish_dropped),
      .o_layer_credit          (layer_credit)
  );

  // stage 0, read the a-posteriori column
  assign o_decode_re = issue_valid && !issue.void_entry;
  assign o_decode_rbank = context_bank[issue.context_id];
  assign o_decode_rcolumn = issue.column;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
    end else begin
      read_valid_r <= {read_valid_r[READ_STAGES-2:1], issue_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    read_stage_r[1] <= issue;
    for (int stage = 2; stage < READ_STAGES; stage++) begin
      read_stage_r[stage] <= read_stage_r[stage-1];
    end
  end

  // stages 2 and 3, rotate into check order, read the row state and signs
  bnc_ldpc_shifter #(
      .LANE_W(APP_W)
  ) u_forward (
      .i_clk  (i_clk),
      .i_data (i_decode_rdata),
      .i_shift(read_stage_r[2].shift),
      .i_lift (context_lift[read_stage_r[2].context_id]),
      .o_data (shifted)
  );

  assign check_read = read_valid_r[2] && read_stage_r[2].first;
  assign check_raddr = check_read ? {read_stage_r[2].context_id, read_stage_r[2].row}
                                  : {layer_head.context_id, layer_head.row};

  bnc_ram_1r1w #(
      .DEPTH  (CONTEXTS * BG_ROWS_MAX),
      .WIDTH  ($bits(check_state_t)),
      .OUT_REG(1'b0)
  ) u_check_state (
      .i_clk  (i_clk),
      .i_we   (check_write),
      .i_waddr({read_stage_r[6].context_id, read_stage_r[6].row}),
      .i_wdata(check_wdata),
      .i_re   (check_read | layer_start),
      .i_raddr(check_raddr),
      .o_rdata(check_rdata)
  );

  bnc_ram_1r1w #(
      .DEPTH  (CONTEXTS * BG_NNZ_MAX),
      .WIDTH  (LANES),
      .OUT_REG(1'b0)
  ) u_signs (
      .i_clk  (i_clk),
      .i_we   (write_valid_r[5] && !discard),
      .i_waddr({write_tail5_r.context_id, write_tail5_r.index}),
      .i_wdata(message_sign5_r),
      .i_re   (read_valid_r[2]),
      .i_raddr({read_stage_r[2].context_id, read_stage_r[2].index}),
      .o_rdata(sign_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (read_valid_r[3] && read_stage_r[3].first) begin
      old_position_r <= check_rdata.position;
      old_mag1_r <= check_rdata.mag1;
      old_mag2_r <= check_rdata.mag2;
    end
    if (read_valid_r[3]) begin
      sign_r <= sign_rdata;
    end
  end

  // stage 4, variable-to-check values
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] magnitude;
      logic signed [APP_W:0] message;
      magnitude = read_stage_r[4].position == old_position_r[lane] ? old_mag2_r[lane]
                                                                  : old_mag1_r[lane];
      message = '0;
      if (read_stage_r[4].iteration != '0) begin
        message = sign_r[lane] ? -$signed({2'b00, magnitude}) : $signed({2'b00, magnitude});
      end
      q_nxt[lane] = saturate($signed({shifted[lane][APP_W-1], shifted[lane]}) - message);
    end
  end

  always_ff @(posedge i_clk) begin
    q_r <= q_nxt;
    for (int lane = 0; lane < LANES; lane++) begin
      hard_r[lane] <= shifted[lane][APP_W-1];
    end
  end

  // stage 5, running minima, sign product and check parity
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] magnitude;
      logic negative;
      negative  = q_r[lane][APP_W-1];
      magnitude = negative ? MAG_W'(-q_r[lane]) : MAG_W'(q_r[lane]);
      if (read_stage_r[5].first) begin
        running_nxt.min1[lane] = MAG_MAX;
        running_nxt.min2[lane] = MAG_MAX;
        running_nxt.position[lane] = '0;
        running_nxt.sign_product[lane] = 1'b0;
        running_nxt.parity[lane] = 1'b0;
      end else begin
        running_nxt.min1[lane] = running_r.min1[lane];
        running_nxt.min2[lane] = running_r.min2[lane];
        running_nxt.position[lane] = running_r.position[lane];
        running_nxt.sign_product[lane] = running_r.sign_product[lane];
        running_nxt.parity[lane] = running_r.parity[lane];
      end
      if (magnitude < running_nxt.min1[lane]) begin
        running_nxt.min2[lane] = running_nxt.min1[lane];
        running_nxt.min1[lane] = magnitude;
        running_nxt.position[lane] = read_stage_r[5].position;
      end else if (magnitude < running_nxt.min2[lane]) begin
        running_nxt.min2[lane] = magnitude;
      end
      running_nxt.sign_product[lane] = running_nxt.sign_product[lane] ^ negative;
      running_nxt.parity[lane] = running_nxt.parity[lane] ^ hard_r[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r[5]) begin
      running_r <= running_nxt;
      if (read_stage_r[5].last) begin
        final_r <= running_nxt;
      end
    end
  end

  assign queue_wdata = '{
          column: read_stage_r[5].column,
          shift: read_stage_r[5].shift,
          position: read_stage_r[5].position,
          index: read_stage_r[5].index,
          void_entry: read_stage_r[5].void_entry,
          hard: hard_r,
          q: q_r
      };

  bnc_ram_1r1w #(
      .DEPTH  (QUEUE_DEPTH),
      .WIDTH  ($bits(queue_entry_t)),
      .OUT_REG(1'b0)
  ) u_queue (
      .i_clk  (i_clk),
      .i_we   (read_valid_r[5]),
      .i_waddr(queue_write_ptr_r),
      .i_wdata(queue_wdata),
      .i_re   (queue_pop),
      .i_raddr(queue_read_ptr_r),
      .o_rdata(queue_rdata)
  );

  // stage 6, store the row state and hand the row to the write side
  always_comb begin
    check_wdata.sign_product = final_r.sign_product;
    for (int lane = 0; lane < LANES; lane++) begin
      check_wdata.position[lane] = final_r.position[lane];
      check_wdata.mag1[lane] = normalize(final_r.min1[lane]);
      check_wdata.mag2[lane] = normalize(final_r.min2[lane]);
    end
  end

  assign check_write = read_valid_r[6] && read_stage_r[6].last && !read_stage_r[6].void_entry;

  assign layer_push = '{
          context_id: read_stage_r[6].context_id,
          row: read_stage_r[6].row,
          degree: read_stage_r[6].position + 1'b1,
          iteration: read_stage_r[6].iteration,
          iteration_end: read_stage_r[6].iteration_end
      };

  bnc_fifo #(
      .WIDTH  ($bits(layer_t)),
      .DEPTH  (LAYER_DEPTH),
      .USE_RAM(1'b0)
  ) u_layers (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(read_valid_r[6] && read_stage_r[6].last),
      .o_push_ready(layer_push_ready),
      .i_push_data (layer_push),
      .o_pop_valid (layer_pop_valid),
      .i_pop_ready (layer_start),
      .o_pop_data  (layer_head),
      .o_count     (layer_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_write_ptr_r <= '0;
      unsatisfied_r <= '0;
    end else begin
      if (read_valid_r[5]) begin
        queue_write_ptr_r <= queue_write_ptr_r + 1'b1;
      end
      if (check_write) begin
        unsatisfied_r[read_stage_r[6].context_id][read_stage_r[6].iteration[0]] <=
            unsatisfied_r[read_stage_r[6].context_id][read_stage_r[6].iteration[0]] |
            |(final_r.parity & lane_mask(context_lift[read_stage_r[6].context_id]));
      end
      if (decision_valid) begin
        unsatisfied_r[decision_context][decision_iteration[0]] <= 1'b0;
      end
      if (o_finish_valid) begin
        unsatisfied_r[finish_context] <= '0;
      end
    end
  end

  // write stage 0, start a row once its state is stored
  assign layer_start = !write_open_r && layer_pop_valid && !check_read;
  assign queue_pop = layer_start || write_open_r;
  assign write_context = write_open_r ? write_context_r : layer_head.context_id;
  assign write_degree = write_open_r ? write_degree_r : layer_head.degree;
  assign write_iteration = write_open_r ? write_iteration_r : layer_head.iteration;
  assign write_iteration_end = write_open_r ? write_iteration_end_r : layer_head.iteration_end;
  assign write_count = write_open_r ? write_count_r : '0;

  assign write_valid = queue_pop;

  always_comb begin
    write_entry.context_id = write_context;
    write_entry.last = write_count + 1'b1 == write_degree;
    write_entry.iteration_end = write_iteration_end && write_count + 1'b1 == write_degree;
    write_entry.iteration = write_iteration;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_open_r <= 1'b0;
      write_count_r <= '0;
      queue_read_ptr_r <= '0;
    end else begin
      if (queue_pop) begin
        queue_read_ptr_r <= queue_read_ptr_r + 1'b1;
        write_open_r <= !write_entry.last;
        write_count_r <= write_count + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (layer_start) begin
      write_context_r <= layer_head.context_id;
      write_degree_r <= layer_head.degree;
      write_iteration_r <= layer_head.iteration;
      write_iteration_end_r <= layer_head.iteration_end;
    end
  end

  // write stage 1, queue entry and row state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= '0;
    end else begin
      write_valid_r <= {write_valid_r[4:1], write_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    write_stage1_r <= write_entry;
    write_first_r  <= layer_start;
    write_stage2_r <= write_stage1_r;
    if (write_valid_r[1]) begin
      entry_r <= queue_rdata;
      if (write_first_r) begin
        new_state_r <= check_rdata;
      end
    end
  end

  // write stage 2, check-to-variable messages and new a-posteriori values
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] magnitude;
      logic signed [APP_W:0] message;
      magnitude = entry_r.position == new_state_r.position[lane] ? new_state_r.mag2[lane]
                                                                  : new_state_r.mag1[lane];
      message_sign[lane] = new_state_r.sign_product[lane] ^ entry_r.q[lane][APP_W-1];
      message = message_sign[lane] ? -$signed({2'b00, magnitude}) : $signed({2'b00, magnitude});
      updated[lane] = saturate($signed({entry_r.q[lane][APP_W-1], entry_r.q[lane]}) + message);
      hard_new[lane] = updated[lane][APP_W-1];
    end
    changed = |((hard_new ^ entry_r.hard) & lane_mask(context_lift[write_stage2_r.context_id]));
    unshift = entry_r.shift == '0 ? '0
                                  : SHIFT_W'(context_lift[write_stage2_r.context_id] - LIFT_W'(entry_r.shift));
  end

  always_ff @(posedge i_clk) begin
    write_stage3_r <= write_stage2_r;
    write_tail3_r <= '{
        context_id: write_stage2_r.context_id,
        void_entry: entry_r.void_entry,
        iteration: write_stage2_r.iteration,
        column: entry_r.column,
        index: entry_r.index
    };
    write_tail4_r <= write_tail3_r;
    write_tail5_r <= write_tail4_r;
    updated_r <= updated;
    unshift_r <= unshift;
    changed_r <= changed;
    message_sign3_r <= message_sign;
    message_sign4_r <= message_sign3_r;
    message_sign5_r <= message_sign4_r;
  end

  // write stage 3, stop decision at the last circulant of an iteration
  assign decision_valid = write_valid_r[3] && write_stage3_r.iteration_end &&
      !write_tail3_r.void_entry && !context_aborted[write_stage3_r.context_id] &&
      !context_stopping[write_stage3_r.context_id];
  assign decision_context = write_stage3_r.context_id;
  assign decision_iteration = write_stage3_r.iteration;
  assign decision_final =
      (!unsatisfied_r[decision_context][decision_iteration[0]] &&
       !changed_acc_r[decision_context] && !changed_r) ||
      decision_iteration + 1'b1 == context_max_iterations[decision_context];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      changed_acc_r <= '0;
    end else begin
      if (decision_valid) begin
        changed_acc_r[decision_context] <= 1'b0;
      end else if (write_valid_r[3] && !write_tail3_r.void_entry) begin
        changed_acc_r[write_stage3_r.context_id] <= changed_acc_r[write_stage3_r.context_id] | changed_r;
      end
      if (o_finish_valid) begin
        changed_acc_r[finish_context] <= 1'b0;
      end
    end
  end

  // write stages 3 and 4, rotate back into column order
  bnc_ldpc_shifter #(
      .LANE_W(APP_W)
  ) u_backward (
      .i_clk  (i_clk),
      .i_data (updated_r),
      .i_shift(unshift_r),
      .i_lift (context_lift[write_stage3_r.context_id]),
      .o_data (written)
  );

  // write stage 5, a-posteriori column, message signs and retirement
  // a void entry is only issued for a halted context, so the iteration rule
  // discards it too
  assign discard = context_aborted[write_tail5_r.context_id] ||
      (context_stopping[write_tail5_r.context_id] &&
       write_tail5_r.iteration > context_stop_iteration[write_tail5_r.context_id]);

  assign o_decode_we = write_valid_r[5] && !discard;
  assign o_decode_wbank = context_bank[write_tail5_r.context_id];
  assign o_decode_wcolumn = write_tail5_r.column;
  assign o_decode_wdata = written;
  assign clear_valid = write_valid_r[5] && !write_tail5_r.void_entry;
  assign retire_valid = write_valid_r[5];

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r[6] && read_stage_r[6].last |-> layer_push_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && !issue.void_entry |-> LIFT_W'(issue.shift) < context_lift[issue.context_id]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(check_read && layer_start));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid_r[5] && write_tail5_r.void_entry |-> discard);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) layer_count <= layer_credit);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) decision_valid |-> write_stage3_r.last);

endmodule
