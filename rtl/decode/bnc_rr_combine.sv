module bnc_rr_combine
  import bnc_pkg::*;
  import bnc_decode_pkg::*;
  import bnc_rr_pkg::*;
#(
    parameter int OUT_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_block_rst_n,
    input logic i_clear,
    input logic i_prior_valid,
    input logic [COMBINE_WORD_W-1:0] i_prior_index,
    input logic [AXI_DATA_W-1:0] i_prior_data,
    input logic i_chunk_valid,
    output logic o_chunk_ready,
    input llr_word_t i_chunk_data,
    input logic [POSITION_W:0] i_chunk_count,
    input position_t i_chunk_position,
    input position_t i_ncb,
    output logic o_fill_idle,
    input logic i_emit_start,
    input decode_cmd_t i_emit_cmd,
    input logic i_emit_drop,
    input logic [5:0] i_emit_columns,
    input logic [LIFT_W-1:0] i_emit_lift,
    output logic o_emit_busy,
    input logic [NUM_JOBS-1:0] i_dead,
    output logic [NUM_ENGINES-1:0] o_load_valid,
    input logic [NUM_ENGINES-1:0] i_load_ready,
    output load_beat_t [NUM_ENGINES-1:0] o_load
);

  localparam int WINDOW_LANES = 2 * WORD_LLRS;
  localparam int SPAN_LANES = COMBINE_BANKS * WORD_LLRS;
  localparam int SPAN_W = SPAN_LANES * ACC_W;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int EMIT_STAGES = 4;
  localparam acc_t ACC_MAX = acc_t'((1 << (ACC_W - 1)) - 1);
  localparam acc_t ACC_MIN = -ACC_MAX;
  localparam acc_t APP_MAX = acc_t'((1 << (APP_W - 1)) - 1);

  typedef logic [COMBINE_WORD_W-1:0] word_index_t;
  typedef logic [COMBINE_ADDR_W-1:0] combine_addr_t;
  typedef acc_t [WORD_LLRS-1:0] acc_word_t;

  typedef struct packed {
    logic                            valid;
    word_index_t                     index;
    logic [WORD_LLRS-1:0]            mask;
    logic [WORD_LLRS-1:0][LLR_W-1:0] llr;
  } update_t;

  typedef struct packed {
    logic        valid;
    word_index_t index;
    acc_word_t   data;
  } written_t;

  // banks
  logic [COMBINE_BANKS-1:0] bank_we;
  combine_addr_t [COMBINE_BANKS-1:0] bank_waddr;
  acc_word_t [COMBINE_BANKS-1:0] bank_wdata;
  logic [COMBINE_BANKS-1:0] bank_re;
  combine_addr_t [COMBINE_BANKS-1:0] bank_raddr;
  acc_word_t [COMBINE_BANKS-1:0] bank_rdata;
  logic [COMBINE_WORDS-1:0] word_valid_r;

  // accumulation pipeline
  logic split_r;
  logic [POSITION_W:0] first_len_r;
  logic piece_split;
  logic [POSITION_W:0] piece_len;
  logic [POSITION_W:0] piece_skip;
  position_t piece_position;
  logic [WORD_LLRS-1:0][LLR_W-1:0] piece_llr;
  logic [WINDOW_LANES-1:0][LLR_W-1:0] window_llr;
  logic [WINDOW_LANES-1:0] window_mask;
  logic piece_take;
  update_t [1:0] piece_update;
  update_t [1:0] read_stage_r;
  update_t [1:0] add_stage_r;
  written_t [1:0] write_stage_r;
  written_t [1:0] history1_r;
  written_t [1:0] history2_r;
  written_t [1:0] sum;

  // column output
  logic emit_active_r;
  decode_cmd_t emit_cmd_r;
  logic emit_drop_r;
  logic [5:0] emit_columns_r;
  logic [LIFT_W-1:0] emit_lift_r;
  logic [5:0] emit_column_r;
  position_t emit_start_r;
  logic emit_issue;
  logic [EMIT_STAGES-1:0] emit_stage_valid_r;
  logic [OUT_COUNT_W:0] out_claimed;
  word_index_t emit_word;
  word_index_t [COMBINE_BANKS-1:0] emit_index;
  logic [COMBINE_BANKS-1:0] emit_read;

  typedef struct packed {
    logic [5:0]            column;
    logic                  first;
    logic                  last;
    logic [POSITION_W-1:0] offset;
    word_index_t           word;
  } emit_meta_t;

  emit_meta_t [2:0] emit_meta_r;
  logic [1:0][COMBINE_BANKS-1:0] emit_read_r;
  logic [1:0][COMBINE_BANKS-1:0][COMBINE_WORD_W-1:0] emit_index_r;
  acc_word_t [COMBINE_BANKS-1:0] bank_value;
  acc_word_t [COMBINE_BANKS-1:0] rotated;
  acc_t [SPAN_LANES-1:0] span_r;
  acc_t [SPAN_LANES-1:0] window;
  logic [LIFT_MAX-1:0][APP_W-1:0] app_r;
  logic [5:0] app_column_r;
  logic app_first_r;
  logic app_last_r;

  logic out_push;
  load_beat_t out_beat;
  logic out_push_ready;
  logic out_pop_valid;
  logic out_pop;
  load_beat_t out_head;
  logic head_drop;
  logic pass_drop_r;
  logic load_valid_r;
  load_beat_t load_r;
  logic load_take;
  logic load_valid_nxt;
  logic load_engine_nxt;
  logic [NUM_ENGINES-1:0] load_valid_port_r;
  logic load_drop_nxt;

  typedef struct packed {
    job_t job;
    logic engine;
    logic drop;
    logic first;
  } load_fields_t;

  load_fields_t load_fields_port_r;
  load_beat_t load_port;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  function automatic acc_t saturate_add(acc_t value, logic [LLR_W-1:0] llr);
    logic signed [ACC_W:0] total;
    total = (ACC_W + 1)'(value) + (ACC_W + 1)'(signed'(llr));
    if (total > (ACC_W + 1)'(ACC_MAX)) begin
      return ACC_MAX;
    end else if (total < (ACC_W + 1)'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return acc_t'(total);
  endfunction

  // Every bank lies below the wrappers' macro size limit, but the sixteen of them in flops
  // would take several times the area of their macros, so they are placed in macros anyway.
  for (genvar bank = 0; bank < COMBINE_BANKS; bank++) begin : g_bank
    bnc_ram_1r1w #(
        .DEPTH        (COMBINE_DEPTH),
        .WIDTH        (WORD_LLRS * ACC_W),
        .OUT_REG      (1'b1),
        .ALWAYS_MACROS(1'b1)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (bank_we[bank]),
        .i_waddr(bank_waddr[bank]),
        .i_wdata(bank_wdata[bank]),
        .i_re   (bank_re[bank]),
        .i_raddr(bank_raddr[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // a chunk that wraps past Ncb goes in as two pieces
  always_comb begin
    piece_skip = split_r ? first_len_r : '0;
    piece_position = split_r ? '0 : i_chunk_position;
    piece_split = !split_r &&
        (NCB_W + 1)'(i_chunk_position) + (NCB_W + 1)'(i_chunk_count) > (NCB_W + 1)'(i_ncb);
    if (split_r) begin
      piece_len = i_chunk_count - first_len_r;
    end else if (piece_split) begin
      piece_len = (POSITION_W + 1)'(i_ncb - i_chunk_position);
    end else begin
      piece_len = i_chunk_count;
    end
    piece_llr = i_chunk_data >> (LLR_W * piece_skip);
    window_llr = (WINDOW_LANES * LLR_W)'(piece_llr) << (LLR_W * piece_position[POSITION_W-1:0]);
    window_mask = ((WINDOW_LANES)'(1) << piece_len) - 1'b1;
    window_mask = window_mask << piece_position[POSITION_W-1:0];
    piece_update[0].valid = i_chunk_valid;
    piece_update[0].index = word_index_t'(piece_position >> POSITION_W);
    piece_update[0].mask = window_mask[WORD_LLRS-1:0];
    piece_update[0].llr = window_llr[WORD_LLRS-1:0];
    piece_update[1].valid = i_chunk_valid && window_mask[WINDOW_LANES-1:WORD_LLRS] != '0;
    piece_update[1].index = piece_update[0].index + 1'b1;
    piece_update[1].mask = window_mask[WINDOW_LANES-1:WORD_LLRS];
    piece_update[1].llr = window_llr[WINDOW_LANES-1:WORD_LLRS];
  end

  assign piece_take = i_chunk_valid && !emit_active_r;
  assign o_chunk_ready = i_rst_n && !emit_active_r && !piece_split;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_r <= 1'b0;
    end else if (piece_take) begin
      split_r <= piece_split;
    end
  end

  always_ff @(posedge i_clk) begin
    if (piece_take && piece_split) begin
      first_len_r <= piece_len;
    end
  end

  // read, add with the newest value in flight, write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_stage_r <= '0;
      add_stage_r <= '0;
      write_stage_r <= '0;
      history1_r <= '0;
      history2_r <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        read_stage_r[port] <= piece_update[port];
        read_stage_r[port].valid <= piece_take && piece_update[port].valid;
      end
      add_stage_r <= read_stage_r;
      write_stage_r <= sum;
      history1_r <= write_stage_r;
      history2_r <= history1_r;
    end
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      acc_word_t old;
      logic [COMBINE_BANK_W-1:0] bank;
      bank = add_stage_r[port].index[COMBINE_BANK_W-1:0];
      old  = word_valid_r[add_stage_r[port].index] ? bank_rdata[bank] : '0;
      for (int older = 0; older < 2; older++) begin
        if (history2_r[older].valid && history2_r[older].index == add_stage_r[port].index) begin
          old = history2_r[older].data;
        end
      end
      for (int older = 0; older < 2; older++) begin
        if (history1_r[older].valid && history1_r[older].index == add_stage_r[port].index) begin
          old = history1_r[older].data;
        end
      end
      for (int older = 0; older < 2; older++) begin
        if (write_stage_r[older].valid && write_stage_r[older].index == add_stage_r[port].index)
        begin
          old = write_stage_r[older].data;
        end
      end
      sum[port].valid = add_stage_r[port].valid;
      sum[port].index = add_stage_r[port].index;
      for (int lane = 0; lane < WORD_LLRS; lane++) begin
        sum[port].data[lane] = add_stage_r[port].mask[lane] ?
            saturate_add(old[lane], add_stage_r[port].llr[lane]) : old[lane];
      end
    end
  end

  // bank ports
  always_comb begin
    bank_we = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    bank_re = '0;
    bank_raddr = '0;
    for (int port = 0; port < 2; port++) begin
      if (write_stage_r[port].valid) begin
        bank_we[write_stage_r[port].index[COMBINE_BANK_W-1:0]] = 1'b1;
        bank_waddr[write_stage_r[port].index[COMBINE_BANK_W-1:0]] =
            combine_addr_t'(write_stage_r[port].index >> COMBINE_BANK_W);
        bank_wdata[write_stage_r[port].index[COMBINE_BANK_W-1:0]] = write_stage_r[port].data;
      end
    end
    if (i_prior_valid) begin
      bank_we[i_prior_index[COMBINE_BANK_W-1:0]] = 1'b1;
      bank_waddr[i_prior_index[COMBINE_BANK_W-1:0]] =
          combine_addr_t'(i_prior_index >> COMBINE_BANK_W);
      for (int lane = 0; lane < WORD_LLRS; lane++) begin
        bank_wdata[i_prior_index[COMBINE_BANK_W-1:0]][lane] =
            acc_t'(signed'(i_prior_data[8*lane+:8]));
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (piece_take && piece_update[port].valid) begin
        bank_re[piece_update[port].index[COMBINE_BANK_W-1:0]] = 1'b1;
        bank_raddr[piece_update[port].index[COMBINE_BANK_W-1:0]] =
            combine_addr_t'(piece_update[port].index >> COMBINE_BANK_W);
      end
    end
    for (int bank = 0; bank < COMBINE_BANKS; bank++) begin
      if (emit_read[bank]) begin
        bank_re[bank] = 1'b1;
        bank_raddr[bank] = combine_addr_t'(emit_index[bank] >> COMBINE_BANK_W);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      word_valid_r <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (write_stage_r[port].valid) begin
          word_valid_r[write_stage_r[port].index] <= 1'b1;
        end
      end
      if (i_prior_valid) begin
        word_valid_r[i_prior_index] <= 1'b1;
      end
    end
  end

  assign o_fill_idle = !split_r && read_stage_r[0].valid == 1'b0 && add_stage_r[0].valid == 1'b0 &&
      write_stage_r[0].valid == 1'b0 && read_stage_r[1].valid == 1'b0 &&
      add_stage_r[1].valid == 1'b0 && write_stage_r[1].valid == 1'b0;

  // column output: read the sixteen words from the column start, rotate, shift, saturate
  assign out_claimed = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'($countones(
      emit_stage_valid_r
  ));
  assign emit_issue = emit_active_r && out_claimed < (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign emit_word = word_index_t'(emit_start_r >> POSITION_W);

  always_comb begin
    for (int bank = 0; bank < COMBINE_BANKS; bank++) begin
      logic [COMBINE_BANK_W-1:0] ahead;
      ahead = COMBINE_BANK_W'(bank) - emit_word[COMBINE_BANK_W-1:0];
      emit_index[bank] = emit_word + word_index_t'(ahead);
      emit_read[bank] = emit_issue &&
          (COMBINE_WORD_W + 1)'(emit_index[bank]) < (COMBINE_WORD_W + 1)'(COMBINE_WORDS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_active_r <= 1'b0;
      emit_stage_valid_r <= '0;
    end else begin
      if (i_emit_start) begin
        emit_active_r <= 1'b1;
      end else if (emit_issue && emit_column_r == emit_columns_r - 1'b1) begin
        emit_active_r <= 1'b0;
      end
      emit_stage_valid_r <= {emit_stage_valid_r[EMIT_STAGES-2:0], emit_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_emit_start) begin
      emit_cmd_r <= i_emit_cmd;
      emit_drop_r <= i_emit_drop;
      emit_columns_r <= i_emit_columns;
      emit_lift_r <= i_emit_lift;
      emit_column_r <= '0;
      emit_start_r <= '0;
    end else if (emit_issue) begin
      emit_column_r <= emit_column_r + 1'b1;
      emit_start_r  <= emit_start_r + position_t'(emit_lift_r);
    end
  end

  always_ff @(posedge i_clk) begin
    emit_meta_r[0].column <= emit_column_r;
    emit_meta_r[0].first <= emit_column_r == '0;
    emit_meta_r[0].last <= emit_column_r == emit_columns_r - 1'b1;
    emit_meta_r[0].offset <= emit_start_r[POSITION_W-1:0];
    emit_meta_r[0].word <= emit_word;
    emit_meta_r[2:1] <= emit_meta_r[1:0];
    emit_read_r[0] <= emit_read;
    emit_read_r[1] <= emit_read_r[0];
    for (int bank = 0; bank < COMBINE_BANKS; bank++) begin
      emit_index_r[0][bank] <= emit_index[bank];
    end
    emit_index_r[1] <= emit_index_r[0];
  end

  // window of 256 positions from the column's first word
  always_comb begin
    for (int bank = 0; bank < COMBINE_BANKS; bank++) begin
      bank_value[bank] = (emit_read_r[1][bank] && word_valid_r[emit_index_r[1][bank]]) ?
          bank_rdata[bank] : '0;
    end
    rotated = bank_value;
    for (int step = 0; step < COMBINE_BANK_W; step++) begin
      if (emit_meta_r[1].word[step]) begin
        rotated = SPAN_W'({rotated, rotated} >> ((WORD_LLRS * ACC_W) << step));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    span_r <= rotated;
  end

  // the column's values start at its offset in the first word
  always_comb begin
    window = span_r;
    for (int step = 0; step < POSITION_W; step++) begin
      if (emit_meta_r[2].offset[step]) begin
        window = window >> (ACC_W << step);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LIFT_MAX; lane++) begin
      if (lane >= int'(emit_lift_r)) begin
        app_r[lane] <= '0;
      end else if (window[lane] > APP_MAX) begin
        app_r[lane] <= APP_W'(APP_MAX);
      end else if (window[lane] < -APP_MAX) begin
        app_r[lane] <= APP_W'(-APP_MAX);
      end else begin
        app_r[lane] <= APP_W'(window[lane]);
      end
    end
    app_column_r <= emit_meta_r[2].column;
    app_first_r  <= emit_meta_r[2].first;
    app_last_r   <= emit_meta_r[2].last;
  end

  assign out_push = emit_stage_valid_r[EMIT_STAGES-1];
  assign out_beat.cmd = emit_cmd_r;
  assign out_beat.drop = emit_drop_r;
  assign out_beat.first = app_first_r;
  assign out_beat.last = app_last_r;
  assign out_beat.column = app_column_r;
  assign out_beat.app = app_r;

  bnc_fifo #(
      .WIDTH  ($bits(load_beat_t)),
      .DEPTH  (OUT_DEPTH),
      .USE_RAM(1'b1)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      .o_push_ready(out_push_ready),
      .i_push_data (out_beat),
      .o_pop_valid (out_pop_valid),
      .i_pop_ready (out_pop),
      .o_pop_data  (out_head),
      .o_count     (out_count)
  );

  assign out_pop = out_pop_valid && (!load_valid_r || load_take);
  assign o_emit_busy = emit_active_r || emit_stage_valid_r != '0;

  // A load that began before its job's abort may leave after the engine's abort cycle, which
  // would then miss it. Drop is therefore settled as the first beat leaves, and the later
  // beats repeat it. The first beat's drop follows the abort marks while it waits in the
  // output register, one cycle behind them, which the engine's own abort cycle covers.
  assign load_take = load_valid_r && i_load_ready[load_r.cmd.engine];
  assign head_drop = out_head.first ? out_head.drop || i_dead[out_head.cmd.job] :
      (load_take && load_r.first) ? load_r.drop : pass_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
      pass_drop_r  <= 1'b0;
    end else begin
      if (out_pop) begin
        load_valid_r <= 1'b1;
      end else if (load_take) begin
        load_valid_r <= 1'b0;
      end
      if (load_take && load_r.first) begin
        pass_drop_r <= load_r.drop;
      end
    end
  end

  // output register
  assign load_drop_nxt = out_pop ? head_drop : load_r.drop || i_dead[load_r.cmd.job];

  always_ff @(posedge i_clk) begin
    if (out_pop) begin
      load_r <= out_head;
    end
    if (out_pop || (load_valid_r && load_r.first)) begin
      load_r.drop <= load_drop_nxt;
    end
  end

  // The fields that also steer the output register reach the ports through a copy. The
  // reset only keeps the copy apart from the output register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_fields_port_r <= '0;
    end else begin
      if (out_pop) begin
        load_fields_port_r.job <= out_head.cmd.job;
        load_fields_port_r.engine <= out_head.cmd.engine;
        load_fields_port_r.first <= out_head.first;
      end
      if (out_pop || (load_valid_r && load_r.first)) begin
        load_fields_port_r.drop <= load_drop_nxt;
      end
    end
  end

  always_comb begin
    load_port = load_r;
    load_port.cmd.job = load_fields_port_r.job;
    load_port.cmd.engine = load_fields_port_r.engine;
    load_port.drop = load_fields_port_r.drop;
    load_port.first = load_fields_port_r.first;
  end

  // Per-engine valids for the ports are registered from the next output register state.
  // They take the block reset in as well, so no gate follows them.
  assign load_valid_nxt  = out_pop || (load_valid_r && !load_take);
  assign load_engine_nxt = out_pop ? out_head.cmd.engine : load_r.cmd.engine;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_port_r <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        load_valid_port_r[engine] <= i_block_rst_n && load_valid_nxt &&
            load_engine_nxt == 1'(engine);
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      o_load_valid[engine] = load_valid_port_r[engine];
      o_load[engine] = load_port;
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_push || out_push_ready);
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_valid_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_load_valid[engine] == (load_valid_r && load_r.cmd.engine == 1'(engine)));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_load_valid[engine] |-> o_load[engine] == load_r);
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_pop && out_head.drop |-> head_drop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_valid_r && !load_take && load_r.first && i_dead[load_r.cmd.job] |=> load_r.drop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_valid_r && !load_take |=> load_valid_r && $stable(
      {load_r.cmd, load_r.first, load_r.last, load_r.column, load_r.app}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_emit_start && o_emit_busy));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_chunk_valid && emit_active_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_prior_valid && !o_fill_idle));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid |-> i_chunk_count != '0 && i_chunk_count <= (POSITION_W + 1)'(WORD_LLRS) &&
      i_chunk_position < i_ncb);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bank_we & bank_re) == '0 || !emit_active_r);

endmodule
