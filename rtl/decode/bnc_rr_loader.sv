module bnc_rr_loader
  import bnc_pkg::*;
  import bnc_rr_pkg::*;
#(
    parameter int COMMAND_DEPTH = 4,
    parameter int DISCARD_DEPTH = 4,
    parameter int CHUNK_DEPTH   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_block_rst_n,
    input code_header_t [NUM_CODES-1:0] i_headers,
    input logic [NUM_JOBS-1:0] i_dead,
    input logic i_decode_valid,
    output logic o_decode_ready,
    input decode_cmd_t i_decode,
    input logic i_discard_valid,
    output logic o_discard_ready,
    input discard_cmd_t i_discard,
    input logic i_entry_valid,
    input cw_t i_entry_cw,
    input cw_entry_t i_entry,
    input logic i_link_valid,
    input page_t i_link_page,
    input page_t i_link_next,
    output logic o_read_valid,
    output logic [LLR_BANK_W-1:0] o_read_bank,
    output bank_addr_t o_read_addr,
    input logic i_read_grant,
    input logic i_read_data_valid,
    input llr_word_t i_read_data,
    output logic o_free_valid,
    output page_t o_free_page,
    output user_t o_free_user,
    output logic o_reading_valid,
    output job_t o_reading_job,
    input harq_range_t [2:0] i_write_ranges,
    output logic o_harq_rd_req_valid,
    input logic i_harq_rd_req_ready,
    output dma_req_t o_harq_rd_req,
    input logic i_harq_rd_data_valid,
    output logic o_harq_rd_data_ready,
    input dma_rdata_t i_harq_rd_data,
    output logic o_clear,
    output logic o_prior_valid,
    output logic [COMBINE_WORD_W-1:0] o_prior_index,
    output logic [AXI_DATA_W-1:0] o_prior_data,
    output logic o_chunk_valid,
    input logic i_chunk_ready,
    output llr_word_t o_chunk_data,
    output logic [POSITION_W:0] o_chunk_count,
    output position_t o_chunk_position,
    output position_t o_ncb,
    input logic i_fill_idle,
    output logic o_emit_start,
    output decode_cmd_t o_emit_cmd,
    output logic o_emit_drop,
    output logic [5:0] o_emit_columns,
    output logic [LIFT_W-1:0] o_emit_lift,
    input logic i_emit_busy,
    input logic [LLR_PAGES-1:0] i_owner_valid,
    input job_t [LLR_PAGES-1:0] i_owner_job
);

  localparam int READ_LATENCY = 2;
  localparam int CHUNK_COUNT_W = $clog2(CHUNK_DEPTH + 1);
  localparam int COMMAND_COUNT_W = $clog2(COMMAND_DEPTH + 1);

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_LOOKUP,
    LOAD_PRIOR_REQUEST,
    LOAD_PRIOR_DATA,
    LOAD_FILL,
    LOAD_DRAIN,
    LOAD_EMIT
  } load_state_e;

  typedef struct packed {
    logic [POSITION_W:0] count;
    position_t           position;
  } chunk_meta_t;

  typedef struct packed {
    llr_word_t   data;
    chunk_meta_t meta;
  } chunk_t;

  load_state_e state_r;
  logic command_valid;
  logic command_pop;
  decode_cmd_t command_head;
  decode_cmd_t cmd_r;
  logic command_push;
  logic command_push_ready;
  logic [COMMAND_COUNT_W-1:0] command_count;
  logic [COMMAND_COUNT_W-1:0] command_count_nxt;
  logic decode_ready_r;
  logic discard_valid;
  logic discard_pop;
  discard_cmd_t discard_head;
  decode_cmd_t discard_cmd;
  logic [$clog2(DISCARD_DEPTH+1)-1:0] unused_discard_count;
  logic take;
  decode_cmd_t take_cmd;
  logic discard_r;

  logic [NUM_CW-1:0] reported_r;
  cw_entry_t entry_rdata;
  logic [WORDS_W-1:0] lookup_words;
  logic zero_r;
  code_header_t header_r;
  logic [BEATS_W-1:0] prior_beats_r;
  logic [WORDS_W-1:0] words_r;
  logic rotate_r;
  logic [CW_WORD_W-1:0] total_words_r;
  logic [POSITION_W:0] tail_count_r;

  // page walk
  logic [CW_WORD_W-1:0] word_r;
  logic [WORDS_W-1:0] row_word_r;
  logic [3:0] row_r;
  logic [LLR_BANK_W-1:0] line_row_r;
  position_t position_r;
  page_t page_r;
  page_t page_next;
  page_t page_next_r;
  logic next_wanted_r;
  logic next_pending_r;
  logic next_valid_r;
  logic request;
  logic granted;
  logic word_last;
  logic page_end;
  logic row_end;
  logic [POSITION_W:0] word_count;
  position_t position_sum;
  logic [LLR_BANK_W-1:0] line_row;

  logic [READ_LATENCY-1:0] inflight_r;
  chunk_meta_t [READ_LATENCY-1:0] inflight_meta_r;
  logic [CHUNK_COUNT_W:0] chunk_claimed;
  chunk_t chunk_in;
  chunk_t chunk_head;
  logic chunk_push_ready;
  logic chunk_pop_valid;
  logic [CHUNK_COUNT_W-1:0] chunk_count;

  // prior
  logic harq_req_valid_r;
  logic harq_data_ready_r;
  logic harq_data_ready_nxt;
  dma_req_t harq_req_port_r;
  logic [BEATS_W-1:0] prior_beat_r;
  logic prior_error_r;
  logic prior_take;
  logic prior_last;
  logic [ADDR_W:0] prior_stop;
  logic overlap;

  // commands
  bnc_fifo #(
      .WIDTH($bits(decode_cmd_t)),
      .DEPTH(COMMAND_DEPTH)
  ) u_command (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(command_push),
      .o_push_ready(command_push_ready),
      .i_push_data (i_decode),
      .o_pop_valid (command_valid),
      .i_pop_ready (command_pop),
      .o_pop_data  (command_head),
      .o_count     (command_count)
  );

  // The port ready repeats the FIFO's own ready from its next count, and takes the block
  // reset in as well, so the port needs no gate after the register.
  assign command_push = i_decode_valid && decode_ready_r;
  assign command_count_nxt = command_count + COMMAND_COUNT_W'(command_push) -
      COMMAND_COUNT_W'(command_pop);

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_ready_r <= i_block_rst_n;
    end else begin
      decode_ready_r <= i_block_rst_n && command_count_nxt != COMMAND_COUNT_W'(COMMAND_DEPTH);
    end
  end

  assign o_decode_ready = decode_ready_r;

  // Rewritten codewords whose pages are walked and freed without a load. They go first,
  // because they only give pages back.
  bnc_fifo #(
      .WIDTH($bits(discard_cmd_t)),
      .DEPTH(DISCARD_DEPTH)
  ) u_discard (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_discard_valid),
      .o_push_ready(o_discard_ready),
      .i_push_data (i_discard),
      .o_pop_valid (discard_valid),
      .i_pop_ready (discard_pop),
      .o_pop_data  (discard_head),
      .o_count     (unused_discard_count)
  );

  always_comb begin
    discard_cmd = '0;
    discard_cmd.cw = discard_head.cw;
    discard_cmd.job = discard_head.job;
    discard_cmd.user = discard_head.user;
    discard_cmd.bits = discard_head.bits;
  end

  assign discard_pop = state_r == LOAD_IDLE && discard_valid && !i_emit_busy;
  assign command_pop = state_r == LOAD_IDLE && command_valid && !discard_valid && !i_emit_busy;
  assign take = discard_pop || command_pop;
  assign take_cmd = discard_pop ? discard_cmd : command_head;

  // codeword table, written at each report
  bnc_ram_1r1w #(
      .DEPTH  (NUM_CW),
      .WIDTH  ($bits(cw_entry_t)),
      .OUT_REG(1'b0)
  ) u_entries (
      .i_clk  (i_clk),
      .i_we   (i_entry_valid),
      .i_waddr(i_entry_cw),
      .i_wdata(i_entry),
      .i_re   (take),
      .i_raddr(take_cmd.cw),
      .o_rdata(entry_rdata)
  );

  // page links
  bnc_ram_1r1w #(
      .DEPTH  (LLR_PAGES),
      .WIDTH  (PAGE_W),
      .OUT_REG(1'b0)
  ) u_links (
      .i_clk  (i_clk),
      .i_we   (i_link_valid),
      .i_waddr(i_link_page),
      .i_wdata(i_link_next),
      .i_re   (next_wanted_r),
      .i_raddr(page_r),
      .o_rdata(page_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reported_r <= '0;
    end else begin
      if (take) begin
        reported_r[take_cmd.cw] <= 1'b0;
      end
      if (i_entry_valid) begin
        reported_r[i_entry_cw] <= 1'b1;
      end
    end
  end

  // command state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LOAD_IDLE;
      zero_r <= 1'b0;
      discard_r <= 1'b0;
    end else begin
      case (state_r)
        LOAD_IDLE: begin
          if (take) begin
            state_r <= LOAD_LOOKUP;
            zero_r <= i_dead[take_cmd.job] || !reported_r[take_cmd.cw];
            discard_r <= discard_pop;
          end
        end
        LOAD_LOOKUP: begin
          if (discard_r && (zero_r || entry_rdata.job != cmd_r.job || i_dead[cmd_r.job])) begin
            // the abort of the job frees its pages
            zero_r  <= 1'b1;
            state_r <= LOAD_IDLE;
          end else if (discard_r) begin
            state_r <= LOAD_FILL;
          end else if (zero_r || entry_rdata.job != cmd_r.job || i_dead[cmd_r.job]) begin
            zero_r  <= 1'b1;
            state_r <= LOAD_EMIT;
          end else if (cmd_r.harq_combine) begin
            state_r <= LOAD_PRIOR_REQUEST;
          end else begin
            state_r <= LOAD_FILL;
          end
        end
        LOAD_PRIOR_REQUEST: begin
          if (harq_req_valid_r && i_harq_rd_req_ready) begin
            state_r <= LOAD_PRIOR_DATA;
          end
        end
        LOAD_PRIOR_DATA: begin
          if (prior_take && prior_last) begin
            state_r <= LOAD_FILL;
          end
        end
        LOAD_FILL: begin
          if (granted && word_last) begin
            state_r <= LOAD_DRAIN;
          end
        end
        LOAD_DRAIN: begin
          if (inflight_r == '0 && !chunk_pop_valid && i_fill_idle) begin
            state_r <= discard_r ? LOAD_IDLE : LOAD_EMIT;
          end
        end
        default: begin
          state_r <= LOAD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      cmd_r <= take_cmd;
      header_r <= i_headers[take_cmd.code];
    end
    if (state_r == LOAD_LOOKUP) begin
      prior_beats_r <= harq_beats(header_r.ncb);
      words_r <= lookup_words;
      rotate_r <= !lookup_words[0] && lookup_words >= WORDS_W'(LLR_BANKS);
      total_words_r <= CW_WORD_W'(cmd_r.bits) * CW_WORD_W'(lookup_words);
      tail_count_r <= (POSITION_W + 1)'(entry_rdata.columns[POSITION_W-1:0] == '0 ?
          WORD_LLRS : int'(entry_rdata.columns[POSITION_W-1:0]));
    end
  end

  assign lookup_words = WORDS_W'((entry_rdata.columns + COLUMN_W'(WORD_LLRS - 1)) >> POSITION_W);

  assign o_clear = (state_r == LOAD_LOOKUP && !discard_r) ||
      (prior_take && prior_last && (prior_error_r || i_harq_rd_data.error));
  assign o_emit_start = state_r == LOAD_EMIT;
  assign o_emit_cmd = cmd_r;
  assign o_emit_drop = zero_r;
  assign o_emit_columns = header_r.columns;
  assign o_emit_lift = header_r.lift;
  assign o_ncb = header_r.ncb;
  assign o_reading_valid = state_r != LOAD_IDLE && state_r != LOAD_EMIT && !zero_r;
  assign o_reading_job = cmd_r.job;

  // prior request, held back by an overlapping write-back
  assign prior_stop = harq_stop(cmd_r.harq_in_addr, header_r.ncb);

  always_comb begin
    overlap = 1'b0;
    for (int range = 0; range < 3; range++) begin
      if (i_write_ranges[range].valid &&
          (ADDR_W + 1)'(cmd_r.harq_in_addr) < i_write_ranges[range].stop &&
          (ADDR_W + 1)'(i_write_ranges[range].start) < prior_stop) begin
        overlap = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_req_valid_r <= 1'b0;
    end else if (harq_req_valid_r) begin
      harq_req_valid_r <= !i_harq_rd_req_ready;
    end else begin
      harq_req_valid_r <= state_r == LOAD_PRIOR_REQUEST && !overlap;
    end
  end

  // The port reads its own copy of the command fields, which also feed the overlap checks
  // and the page release. The reset only keeps the copy apart from the command register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_req_port_r <= '0;
    end else begin
      if (take) begin
        harq_req_port_r.addr <= take_cmd.harq_in_addr;
        harq_req_port_r.user <= take_cmd.user;
        harq_req_port_r.job  <= take_cmd.job;
      end
      if (state_r == LOAD_LOOKUP) begin
        harq_req_port_r.beats <= harq_beats(header_r.ncb);
      end
    end
  end

  assign o_harq_rd_req_valid = harq_req_valid_r;
  assign o_harq_rd_req = harq_req_port_r;

  // the data ready is registered from the next state for the port
  assign prior_take = i_harq_rd_data_valid && i_rst_n && state_r == LOAD_PRIOR_DATA;
  assign harq_data_ready_nxt =
      (state_r == LOAD_PRIOR_REQUEST && harq_req_valid_r && i_harq_rd_req_ready) ||
      (state_r == LOAD_PRIOR_DATA && !(prior_take && prior_last));

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_data_ready_r <= 1'b0;
    end else begin
      harq_data_ready_r <= i_block_rst_n && harq_data_ready_nxt;
    end
  end

  assign o_harq_rd_data_ready = harq_data_ready_r;
  assign prior_last = prior_beat_r == prior_beats_r - 1'b1;

  always_ff @(posedge i_clk) begin
    if (state_r == LOAD_PRIOR_REQUEST) begin
      prior_beat_r  <= '0;
      prior_error_r <= 1'b0;
    end else if (prior_take) begin
      prior_beat_r  <= prior_beat_r + 1'b1;
      prior_error_r <= prior_error_r || i_harq_rd_data.error;
    end
  end

  // an error anywhere in the prior clears the buffer after the last beat
  assign o_prior_valid = prior_take;
  assign o_prior_index = COMBINE_WORD_W'(prior_beat_r);
  assign o_prior_data = i_harq_rd_data.data;

  // page walk, one word per granted read
  assign word_last = word_r == total_words_r - 1'b1;
  assign page_end = word_r[4:0] == 5'h1F || word_last;
  assign row_end = row_word_r == words_r - 1'b1;
  assign word_count = row_end ? tail_count_r : (POSITION_W + 1)'(WORD_LLRS);
  assign position_sum = position_r + position_t'(word_count);
  assign line_row = word_r[LLR_BANK_W-1:0] == '0 ? row_r[LLR_BANK_W-1:0] : line_row_r;
  assign chunk_claimed = (CHUNK_COUNT_W + 1)'(chunk_count) + (CHUNK_COUNT_W + 1)'($countones(
      inflight_r
  ));
  assign request = state_r == LOAD_FILL && chunk_claimed < (CHUNK_COUNT_W + 1)'(CHUNK_DEPTH) &&
      !(page_end && !word_last && !next_valid_r);
  assign granted = request && i_read_grant;
  assign o_read_valid = request;
  assign o_read_bank = word_r[LLR_BANK_W-1:0] + (rotate_r ? line_row : '0);
  assign o_read_addr = {page_r, word_r[LLR_BANK_W+:LINE_W]};

  always_ff @(posedge i_clk) begin
    if (state_r == LOAD_LOOKUP) begin
      word_r <= '0;
      row_word_r <= '0;
      row_r <= '0;
      line_row_r <= '0;
      position_r <= header_r.k0[cmd_r.rv];
      page_r <= entry_rdata.head;
    end else if (granted) begin
      word_r <= word_r + 1'b1;
      line_row_r <= line_row;
      if (row_end) begin
        row_word_r <= '0;
        row_r <= row_r + 1'b1;
      end else begin
        row_word_r <= row_word_r + 1'b1;
      end
      position_r <= position_sum >= header_r.ncb ? position_sum - header_r.ncb : position_sum;
      if (page_end && !word_last) begin
        page_r <= page_next_r;
      end
    end
  end

  // the next page is looked up as soon as a page is entered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_wanted_r  <= 1'b0;
      next_pending_r <= 1'b0;
      next_valid_r   <= 1'b0;
    end else begin
      next_pending_r <= next_wanted_r;
      if (state_r == LOAD_LOOKUP) begin
        next_wanted_r <= 1'b1;
        next_valid_r  <= 1'b0;
      end else if (granted && page_end && !word_last) begin
        next_wanted_r <= 1'b1;
        next_valid_r  <= 1'b0;
      end else begin
        next_wanted_r <= 1'b0;
        if (next_pending_r) begin
          next_valid_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_pending_r) begin
      page_next_r <= page_next;
    end
  end

  // pages leave as soon as their last word has been read
  assign o_free_valid = granted && page_end;
  assign o_free_page  = page_r;
  assign o_free_user  = cmd_r.user;

  // read data and its chunk description
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= {inflight_r[READ_LATENCY-2:0], granted};
    end
  end

  always_ff @(posedge i_clk) begin
    inflight_meta_r[0].count <= word_count;
    inflight_meta_r[0].position <= position_r;
    inflight_meta_r[READ_LATENCY-1:1] <= inflight_meta_r[READ_LATENCY-2:0];
  end

  assign chunk_in.data = i_read_data;
  assign chunk_in.meta = inflight_meta_r[READ_LATENCY-1];

  bnc_fifo #(
      .WIDTH($bits(chunk_t)),
      .DEPTH(CHUNK_DEPTH)
  ) u_chunk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_read_data_valid && !discard_r),
      .o_push_ready(chunk_push_ready),
      .i_push_data (chunk_in),
      .o_pop_valid (chunk_pop_valid),
      .i_pop_ready (i_chunk_ready),
      .o_pop_data  (chunk_head),
      .o_count     (chunk_count)
  );

  assign o_chunk_valid = chunk_pop_valid;
  assign o_chunk_data = chunk_head.data;
  assign o_chunk_count = chunk_head.meta.count;
  assign o_chunk_position = chunk_head.meta.position;

  // assertions
  dma_req_t harq_req_check;

  assign harq_req_check = '{
          addr: cmd_r.harq_in_addr,
          beats: prior_beats_r,
          user: cmd_r.user,
          job: cmd_r.job
      };

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_read_data_valid || chunk_push_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decode_ready_r == command_push_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_harq_rd_data_ready == (state_r == LOAD_PRIOR_DATA));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_harq_rd_req_valid |-> o_harq_rd_req == harq_req_check);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_data_valid == inflight_r[READ_LATENCY-1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      granted |-> i_owner_valid[page_r] && i_owner_job[page_r] == cmd_r.job);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LOAD_LOOKUP && !zero_r |-> entry_rdata.job == cmd_r.job);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      command_pop && !i_dead[command_head.job] |-> reported_r[command_head.cw]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_pop && !i_dead[discard_head.job] |-> reported_r[discard_head.cw]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_r |-> !o_emit_start && !o_harq_rd_req_valid && !o_chunk_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prior_take && prior_last |-> i_harq_rd_data.last);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_harq_rd_req_valid && !i_harq_rd_req_ready |=> o_harq_rd_req_valid &&
      $stable(
      o_harq_rd_req
  ));

endmodule
