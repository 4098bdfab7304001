module bnc_job_check
  import bnc_pkg::*;
  import bnc_control_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_block_rst_n,
    input  logic                       i_push,
    input  job_desc_t                  i_push_desc,
    output logic                       o_overflow,
    output logic       [          4:0] o_level,
    input  logic                       i_armed_valid,
    input  frame_cfg_t                 i_armed_cfg,
    input  logic                       i_armed_change,
    input  logic                       i_started,
    input  frame_id_t                  i_current,
    input  logic       [FRAME_IDS-1:0] i_refused,
    input  user_cfg_t  [NUM_USERS-1:0] i_users,
    input  code_info_t [NUM_CODES-1:0] i_codes,
    input  job_alloc_t [ NUM_JOBS-1:0] i_jobs,
    output logic                       o_job_valid,
    input  logic                       i_job_ready,
    output host_job_t                  o_job,
    output frame_id_t                  o_frame_id,
    output logic       [   CODE_W-1:0] o_code,
    output logic                       o_busy,
    output logic                       o_wait,
    output logic                       o_code_hold,
    output logic                       o_admit_pending
);

  localparam int STEP_W = 6;
  localparam int SCAN_LAST = NUM_JOBS - 1;
  localparam int DECIDE_STEP = NUM_JOBS + 3;
  localparam int LENGTH_W = SC_W + 1;
  localparam int SUM_W = SC_W + 2;
  localparam int CE_W = NUM_CW_JOB_W + E_W;
  localparam int CAPACITY_W = 22;
  localparam int WORK_W = 22;
  localparam int BUDGET_W = 28;
  localparam int INFO_W = 14;
  localparam int UNITS_W = 18;
  localparam int END_W = ADDR_W + 1;
  localparam int SPAN_W = 7;
  localparam int LIMIT_W = INFO_W + SPAN_W;

  // Rate recovery sums up to this many channel LLRs of magnitude 31 per circular-buffer
  // position, 66 alone or 61 on top of a prior of magnitude 128, and still fits its 12-bit
  // accumulators (2047).
  localparam int SPAN_NEW = 66;
  localparam int SPAN_PRIOR = 61;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_BIND,
    CHECK_RUN,
    CHECK_OFFER
  } check_state_e;

  check_state_e state_r;
  check_state_e state_nxt;
  job_desc_t desc_r;
  job_desc_t desc_port_r;
  logic offer_r;
  logic late_r;
  logic late_port_r;
  logic late_nxt;
  logic [5:0] out_beats_r;
  logic [8:0] harq_beats_r;
  logic refused_r;
  logic refused_nxt;
  invalid_reason_e reason_r;
  invalid_reason_e reason_nxt;
  logic [STEP_W-1:0] step_r;
  logic [SYMBOL_W-1:0] symbols_r;
  sc_t num_sc_r;
  logic [2:0] num_layers_r;

  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  job_desc_t queue_desc;
  logic [4:0] queue_count;
  logic [4:0] level;
  logic push;

  logic bind_match;
  logic bind_wait;
  user_cfg_t user_cfg;
  code_info_t code_info;
  logic [3:0] qm;

  // stage a
  logic [NUM_RANGES-1:0][LENGTH_W-1:0] lengths_r;
  logic ranges_bad_r;
  logic grid_bad_r;
  logic layers_bad_r;
  logic user_bad_r;
  logic code_bad_r;
  logic length_bad_r;
  logic passes_bad_r;
  logic count_bad_r;
  logic [5:0] layer_bits_r;
  logic [CE_W-1:0] ce_r;
  logic [17:0] cw_nnz_r;
  logic [BUDGET_W-1:0] budget_limit_r;
  logic budget_off_r;
  logic [INFO_W-1:0] info_bits_r;
  logic [INFO_W-1:0] ncb_r;
  logic [ITER_W-1:0] max_iter_r;
  logic [SPAN_W-1:0] span_r;
  // stage b
  logic [SUM_W-1:0] sum_r;
  logic [WORK_W-1:0] work_r;
  logic [6:0] out_words_r;
  logic [8:0] harq_words_r;
  logic [LIMIT_W-1:0] e_limit_r;
  // stage c
  logic [16:0] symbol_sc_r;
  logic [UNITS_W-1:0] out_units_r;
  logic [UNITS_W-1:0] harq_units_r;
  logic budget_bad_r;
  logic e_range_bad_r;
  // stage d
  logic [CAPACITY_W-1:0] capacity_r;
  logic [END_W-1:0] out_end_r;
  logic [END_W-1:0] harq_in_end_r;
  logic [END_W-1:0] harq_out_end_r;
  // stage e
  logic capacity_bad_r;
  logic window_bad_r;
  logic harq_bad_r;
  // scan
  job_alloc_t scan_entry_r;
  logic scan_valid_r;
  logic overlap_r;
  logic duplicate_r;

  // The descriptor under validation counts as the head of the queue.
  assign level = queue_count + 5'(state_r != CHECK_IDLE);
  assign push  = i_push && level != 5'(JOB_QUEUE_DEPTH);

  // job queue
  bnc_fifo #(
      .WIDTH  ($bits(job_desc_t)),
      .DEPTH  (JOB_QUEUE_DEPTH),
      .USE_RAM(1'b1)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(queue_ready),
      .i_push_data (i_push_desc),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_desc),
      .o_count     (queue_count)
  );

  assign queue_pop  = state_r == CHECK_IDLE && queue_valid;

  // frame binding
  assign bind_match = i_armed_valid && i_armed_cfg.frame_id == desc_r.frame_id;
  assign bind_wait  = !i_started || frame_newer(desc_r.frame_id, i_current);

  always_comb begin
    state_nxt = state_r;
    late_nxt = late_r;
    refused_nxt = refused_r;
    reason_nxt = reason_r;
    case (state_r)
      CHECK_IDLE: begin
        if (queue_valid) begin
          state_nxt = CHECK_BIND;
        end
      end
      CHECK_BIND: begin
        late_nxt = 1'b0;
        refused_nxt = 1'b0;
        reason_nxt = INVALID_NONE;
        if (i_armed_change) begin
          state_nxt = CHECK_BIND;
        end else if (bind_match) begin
          state_nxt = CHECK_RUN;
        end else if (!bind_wait) begin
          late_nxt = 1'b1;
          refused_nxt = i_refused[desc_r.frame_id];
          state_nxt = CHECK_OFFER;
        end
      end
      CHECK_RUN: begin
        if (i_armed_change) begin
          state_nxt = CHECK_BIND;
        end else if (step_r == STEP_W'(DECIDE_STEP)) begin
          state_nxt = CHECK_OFFER;
          if (user_bad_r) begin
            reason_nxt = INVALID_USER;
          end else if (code_bad_r) begin
            reason_nxt = INVALID_CODE;
          end else if (layers_bad_r) begin
            reason_nxt = INVALID_LAYERS;
          end else if (ranges_bad_r) begin
            reason_nxt = INVALID_RANGES;
          end else if (overlap_r) begin
            reason_nxt = INVALID_OVERLAP;
          end else if (duplicate_r) begin
            reason_nxt = INVALID_DUPLICATE;
          end else if (count_bad_r) begin
            reason_nxt = INVALID_COUNT;
          end else if (length_bad_r) begin
            reason_nxt = INVALID_LENGTH;
          end else if (e_range_bad_r) begin
            reason_nxt = INVALID_E_RANGE;
          end else if (capacity_bad_r) begin
            reason_nxt = INVALID_CAPACITY;
          end else if (passes_bad_r) begin
            reason_nxt = INVALID_PASSES;
          end else if (window_bad_r) begin
            reason_nxt = INVALID_WINDOW;
          end else if (harq_bad_r) begin
            reason_nxt = INVALID_HARQ;
          end else if (budget_bad_r) begin
            reason_nxt = INVALID_BUDGET;
          end else if (grid_bad_r) begin
            reason_nxt = INVALID_GRID;
          end
        end
      end
      default: begin
        // An offer that still depends on the armed configuration goes back
        // to binding when that configuration is replaced or taken.
        if (i_job_ready) begin
          state_nxt = CHECK_IDLE;
        end else if (!late_r && i_armed_change) begin
          state_nxt = CHECK_BIND;
        end
      end
    endcase
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CHECK_IDLE;
      late_r <= 1'b0;
      refused_r <= 1'b0;
      reason_r <= INVALID_NONE;
      step_r <= '0;
    end else begin
      state_r <= state_nxt;
      late_r <= late_nxt;
      refused_r <= refused_nxt;
      reason_r <= reason_nxt;
      step_r <= (state_r == CHECK_RUN) ? step_r + 1'b1 : '0;
    end
  end

  // The offer and the late flag are registers of their own for the port.
  // Synthesis merges registers with the same input unless both are kept, so
  // both sides carry keep. The offer also takes the block's reset input, so
  // that it drops with the unit's reset without a gate at the port.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r <= 1'b0;
      late_port_r <= 1'b0;
    end else begin
      offer_r <= i_block_rst_n && state_nxt == CHECK_OFFER;
      late_port_r <= late_nxt;
    end
  end

  // beat counts of an admissible offer, registered for the scheduler
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beats_r  <= '0;
      harq_beats_r <= '0;
    end else if (state_nxt == CHECK_OFFER && !late_nxt && reason_nxt == INVALID_NONE) begin
      out_beats_r  <= 6'(out_words_r);
      harq_beats_r <= harq_words_r;
    end else begin
      out_beats_r  <= '0;
      harq_beats_r <= '0;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      desc_r <= queue_desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == CHECK_BIND) begin
      symbols_r <= i_armed_cfg.num_symbols;
      num_sc_r <= i_armed_cfg.num_sc;
      num_layers_r <= i_armed_cfg.num_layers;
    end
  end

  // The port takes a copy of the descriptor, because desc_r fans out to every
  // check.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      desc_port_r <= queue_desc;
    end
  end

  // stage a, fields and products
  assign user_cfg = i_users[desc_r.user];
  assign code_info = i_codes[desc_r.code];
  assign qm = bits_per_symbol(desc_r.modulation);

  function automatic logic divisible_by_three(logic [E_W-1:0] value);
    logic [1:0] remainder;
    remainder = '0;
    for (int bit_index = E_W - 1; bit_index >= 0; bit_index--) begin
      case ({
        remainder, value[bit_index]
      })
        3'b000:  remainder = 2'd0;
        3'b001:  remainder = 2'd1;
        3'b010:  remainder = 2'd2;
        3'b011:  remainder = 2'd0;
        3'b100:  remainder = 2'd1;
        default: remainder = 2'd2;
      endcase
    end
    return remainder == '0;
  endfunction

  function automatic logic length_bad(logic [E_W-1:0] e_len, modulation_e modulation);
    if (e_len == '0) begin
      return 1'b1;
    end
    case (modulation)
      MOD_QPSK:  return e_len[0] || e_len[E_W-1];
      MOD_QAM16: return e_len[1:0] != '0;
      MOD_QAM64: return e_len[0] || !divisible_by_three(e_len);
      default:   return e_len[2:0] != '0;
    endcase
  endfunction

  function automatic logic ranges_bad(sc_range_t [NUM_RANGES-1:0] ranges, logic [1:0] last_range,
                                      sc_t num_sc);
    logic bad;
    bad = 1'b0;
    for (int r = 0; r < NUM_RANGES; r++) begin
      if (2'(r) <= last_range) begin
        if (ranges[r].first > ranges[r].last || ranges[r].last >= num_sc) begin
          bad = 1'b1;
        end
        if (r > 0 && ranges[r].first <= ranges[r-1].last) begin
          bad = 1'b1;
        end
      end
    end
    return bad;
  endfunction

  // the channel estimator's intervals need range ends on the 32-subcarrier grid
  function automatic logic grid_bad(sc_range_t [NUM_RANGES-1:0] ranges, logic [1:0] last_range);
    logic bad;
    bad = 1'b0;
    for (int r = 0; r < NUM_RANGES; r++) begin
      if (2'(r) <= last_range && (ranges[r].first[4:0] != '0 || ranges[r].last[4:0] != '1)) begin
        bad = 1'b1;
      end
    end
    return bad;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_RANGES; r++) begin
      lengths_r[r] <= (2'(r) <= desc_r.last_range) ?
          LENGTH_W'(desc_r.ranges[r].last) - LENGTH_W'(desc_r.ranges[r].first) + 1'b1 : '0;
    end
    ranges_bad_r <= ranges_bad(desc_r.ranges, desc_r.last_range, num_sc_r);
    grid_bad_r <= grid_bad(desc_r.ranges, desc_r.last_range);
    layers_bad_r <= desc_r.layer_mask == '0 || (desc_r.layer_mask >> num_layers_r) != '0;
    user_bad_r <= !user_cfg.enable;
    code_bad_r <= !code_info.valid;
    length_bad_r <= length_bad(desc_r.e_len, desc_r.modulation);
    passes_bad_r <= desc_r.max_passes == '0;
    count_bad_r <= desc_r.num_cw == '0;
    layer_bits_r <= 6'($countones(desc_r.layer_mask)) * 6'(qm);
    ce_r <= CE_W'(desc_r.num_cw) * CE_W'(desc_r.e_len);
    cw_nnz_r <= 18'(desc_r.num_cw) * 18'(code_info.nnz);
    budget_limit_r <= BUDGET_W'(user_cfg.budget) * BUDGET_W'(symbols_r);
    budget_off_r <= user_cfg.budget == BUDGET_OFF;
    info_bits_r <= INFO_W'(code_info.columns - 6'(code_info.rows)) * INFO_W'(code_info.lift);
    ncb_r <= INFO_W'(code_info.columns) * INFO_W'(code_info.lift);
    max_iter_r <= code_info.max_iter;
    span_r <= desc_r.new_data ? SPAN_W'(SPAN_NEW) : SPAN_W'(SPAN_PRIOR);
  end

  // stage b, sums
  always_ff @(posedge i_clk) begin
    sum_r <= SUM_W'(lengths_r[0]) + SUM_W'(lengths_r[1]) + SUM_W'(lengths_r[2]) +
        SUM_W'(lengths_r[3]);
    work_r <= WORK_W'(cw_nnz_r) * WORK_W'(max_iter_r);
    out_words_r <= 7'((INFO_W'(info_bits_r) + INFO_W'(127)) >> 7);
    harq_words_r <= 9'((INFO_W'(ncb_r) + INFO_W'(15)) >> 4);
    e_limit_r <= LIMIT_W'(ncb_r) * LIMIT_W'(span_r);
  end

  // stage c
  always_ff @(posedge i_clk) begin
    symbol_sc_r   <= 17'(symbols_r) * 17'(sum_r);
    out_units_r   <= UNITS_W'(desc_r.num_cw) * UNITS_W'(out_words_r);
    harq_units_r  <= UNITS_W'(desc_r.num_cw) * UNITS_W'(harq_words_r);
    budget_bad_r  <= !budget_off_r && BUDGET_W'(work_r) > budget_limit_r;
    e_range_bad_r <= LIMIT_W'(desc_r.e_len) > e_limit_r;
  end

  // stage d, capacity and buffer ends
  always_ff @(posedge i_clk) begin
    capacity_r <= CAPACITY_W'(symbol_sc_r) * CAPACITY_W'(layer_bits_r);
    out_end_r <= END_W'(desc_r.out_addr) + END_W'({out_units_r, 4'b0});
    harq_in_end_r <= END_W'(desc_r.harq_in_addr) + END_W'({harq_units_r, 4'b0});
    harq_out_end_r <= END_W'(desc_r.harq_out_addr) + END_W'({harq_units_r, 4'b0});
  end

  function automatic logic outside(addr_t start, logic [END_W-1:0] stop, addr_t base, addr_t limit);
    return start[3:0] != '0 || start < base || stop > END_W'(limit);
  endfunction

  // stage e, comparisons
  always_ff @(posedge i_clk) begin
    capacity_bad_r <= CE_W'(capacity_r) != ce_r;
    window_bad_r <= outside(
        desc_r.out_addr, out_end_r, user_cfg.window_base, user_cfg.window_limit
    ) || outside(
        desc_r.harq_out_addr, harq_out_end_r, user_cfg.window_base, user_cfg.window_limit
    ) || (!desc_r.new_data && outside(
        desc_r.harq_in_addr, harq_in_end_r, user_cfg.window_base, user_cfg.window_limit
    ));
    harq_bad_r <= !desc_r.new_data &&
        END_W'(desc_r.harq_in_addr) < harq_out_end_r &&
        END_W'(desc_r.harq_out_addr) < harq_in_end_r;
  end

  // admitted jobs, one per cycle
  function automatic logic shares_resource(
      sc_range_t [NUM_RANGES-1:0] ranges, logic [1:0] last_range, logic [NUM_LAYERS-1:0] layers,
      sc_range_t [NUM_RANGES-1:0] other_ranges, logic [1:0] other_last_range,
      logic [NUM_LAYERS-1:0] other_layers);
    logic hit;
    hit = 1'b0;
    for (int a = 0; a < NUM_RANGES; a++) begin
      for (int b = 0; b < NUM_RANGES; b++) begin
        if (2'(a) <= last_range && 2'(b) <= other_last_range &&
            ranges[a].first <= other_ranges[b].last && other_ranges[b].first <= ranges[a].last) begin
          hit = 1'b1;
        end
      end
    end
    return hit && (layers & other_layers) != '0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_valid_r <= 1'b0;
      overlap_r <= 1'b0;
      duplicate_r <= 1'b0;
    end else begin
      scan_valid_r <= state_r == CHECK_RUN && step_r <= STEP_W'(SCAN_LAST);
      if (state_r != CHECK_RUN) begin
        overlap_r   <= 1'b0;
        duplicate_r <= 1'b0;
      end else if (scan_valid_r && scan_entry_r.valid &&
                   scan_entry_r.frame_id == desc_r.frame_id) begin
        if (shares_resource(
                desc_r.ranges,
                desc_r.last_range,
                desc_r.layer_mask,
                scan_entry_r.ranges,
                scan_entry_r.last_range,
                scan_entry_r.layer_mask
            )) begin
          overlap_r <= 1'b1;
        end
        if (scan_entry_r.user == desc_r.user) begin
          duplicate_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    scan_entry_r <= i_jobs[step_r[JOB_W-1:0]];
  end

  logic unused_inputs;

  assign unused_inputs = ^{desc_r.tag, desc_r.rv, desc_r.pass_weight,
                           scan_entry_r.rv, scan_entry_r.release_due, user_cfg.quota, i_armed_cfg.fft_size, i_armed_cfg.cp_len, i_armed_cfg.zc_length,
                           i_armed_cfg.zc_root, i_armed_cfg.tap_window, scan_entry_r.modulation,
                           scan_entry_r.cw_base, scan_entry_r.num_cw, scan_entry_r.columns,
                           scan_entry_r.code, scan_entry_r.stopped};
  assign o_overflow = i_push && !push;
  assign o_level = level;
  assign o_job_valid = offer_r;
  assign o_job.desc = desc_port_r;
  assign o_frame_id = desc_r.frame_id;
  assign o_code = desc_r.code;
  assign o_job.out_beats = out_beats_r;
  assign o_job.harq_beats = harq_beats_r;
  assign o_job.late = late_port_r;
  assign o_job.refused = refused_r;
  assign o_job.reason = reason_r;
  assign o_busy = state_r != CHECK_IDLE;
  assign o_wait = (state_r == CHECK_BIND && !bind_match && bind_wait) ||
      (state_r == CHECK_OFFER && !i_job_ready);
  assign o_code_hold = (state_r == CHECK_RUN && !code_bad_r) ||
      (state_r == CHECK_OFFER && !late_r && reason_r == INVALID_NONE);
  assign o_admit_pending = state_r == CHECK_OFFER && !late_r && reason_r == INVALID_NONE;

  // assertions
  assert property (@(posedge i_clk) offer_r == (state_r == CHECK_OFFER && i_rst_n));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> queue_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready && !i_armed_change |=> o_job_valid && $stable(
      o_job
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready && late_r |=> o_job_valid && $stable(
      o_job
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_admit_pending |-> out_beats_r == 6'(out_words_r) && harq_beats_r == harq_words_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CHECK_RUN |-> step_r <= STEP_W'(DECIDE_STEP));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_admit_pending |-> i_armed_valid && i_armed_cfg.frame_id == desc_r.frame_id);

endmodule
