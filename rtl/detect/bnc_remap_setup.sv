module bnc_remap_setup
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
  import bnc_remap_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  job_alloc_t    [ NUM_JOBS-1:0] i_jobs,
    input  remap_code_t   [NUM_CODES-1:0] i_codes,
    input  logic                          i_start_valid,
    input  logic          [ BUFFER_W-1:0] i_start_buffer,
    input  cw_t                           i_start_cw,
    input  job_t                          i_start_job,
    output logic                          o_start_read,
    output cw_t                           o_start_read_cw,
    input  cw_start_t                     i_start_record,
    output logic                          o_stream_valid,
    input  logic                          i_stream_ready,
    output remap_stream_t                 o_stream
);

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_RECORD = 3'd1,
    STATE_SIZE   = 3'd2,
    STATE_FIRST  = 3'd3,
    STATE_SECOND = 3'd4,
    STATE_STREAM = 3'd5,
    STATE_DONE   = 3'd6
  } state_e;

  state_e state_r;
  state_e state_nxt;
  remap_stream_t stream_r;
  job_alloc_t job;
  logic [NCB_W-1:0] k0_r;
  logic [NCB_W-1:0] ncb_r;
  logic [2:0] index_r;
  logic [1:0] range;
  cb_position_t step_r;
  cb_position_t previous;
  logic [OFFSET_W:0] offset_sum;
  logic carry;
  logic [BG_COL_W:0] column_sum;

  logic divide_start;
  logic [DIVIDE_W-1:0] divide_dividend;
  logic [DIVIDE_W-1:0] divide_divisor;
  logic divide_done;
  logic [DIVIDE_W-1:0] divide_quotient;
  logic [DIVIDE_W-1:0] divide_remainder;
  logic k0_done;
  logic [DIVIDE_W-1:0] k0_quotient;
  logic [DIVIDE_W-1:0] k0_remainder;
  logic unused_fields;

  assign job = i_jobs[stream_r.job];

  // sequencing
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      STATE_IDLE: begin
        if (i_start_valid) begin
          state_nxt = STATE_RECORD;
        end
      end
      STATE_RECORD: state_nxt = STATE_SIZE;
      STATE_SIZE: state_nxt = STATE_FIRST;
      STATE_FIRST: begin
        if (divide_done && k0_done) begin
          state_nxt = STATE_SECOND;
        end
      end
      STATE_SECOND: begin
        if (divide_done) begin
          state_nxt = STATE_STREAM;
        end
      end
      STATE_STREAM: begin
        if (index_r == 3'(QM_MAX - 2)) begin
          state_nxt = STATE_DONE;
        end
      end
      STATE_DONE: begin
        if (i_stream_ready) begin
          state_nxt = STATE_IDLE;
        end
      end
      default: state_nxt = STATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_start_read = state_r == STATE_IDLE && i_start_valid;
  assign o_start_read_cw = i_start_cw;
  assign o_stream_valid = state_r == STATE_DONE;
  assign o_stream = stream_r;

  // range that holds the start subcarrier
  always_comb begin
    range = '0;
    for (int r = NUM_RANGES - 1; r >= 0; r--) begin
      if (2'(r) <= job.last_range && i_start_record.sc >= job.ranges[r].first && i_start_record.sc <= job.ranges[r].last) begin
        range = 2'(r);
      end
    end
  end

  // divisions: C mod Ncb and k0 by Z, then (C mod Ncb) by Z
  assign divide_start = state_r == STATE_SIZE || (state_r == STATE_FIRST && state_nxt == STATE_SECOND);
  assign divide_dividend = state_r == STATE_SIZE ? stream_r.columns : divide_remainder;
  assign divide_divisor = state_r == STATE_SIZE ? DIVIDE_W'(ncb_r) : DIVIDE_W'(stream_r.lift);

  bnc_remap_divide u_divide (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (divide_start),
      .i_dividend (divide_dividend),
      .i_divisor  (divide_divisor),
      .o_done     (divide_done),
      .o_quotient (divide_quotient),
      .o_remainder(divide_remainder)
  );

  bnc_remap_divide u_k0_divide (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (state_r == STATE_SIZE),
      .i_dividend (DIVIDE_W'(k0_r)),
      .i_divisor  (DIVIDE_W'(stream_r.lift)),
      .o_done     (k0_done),
      .o_quotient (k0_quotient),
      .o_remainder(k0_remainder)
  );

  // bit j starts (C mod Ncb) positions after bit j - 1, wrapping at Ncb
  assign previous = stream_r.start[index_r];
  assign offset_sum = {1'b0, previous.offset} + {1'b0, step_r.offset};
  assign carry = offset_sum >= (OFFSET_W + 1)'(stream_r.lift);
  assign column_sum = {1'b0, previous.column} + {1'b0, step_r.column} + (BG_COL_W + 1)'(carry);

  always_ff @(posedge i_clk) begin
    case (state_r)
      STATE_IDLE: begin
        if (i_start_valid) begin
          stream_r.buffer <= i_start_buffer;
          stream_r.cw <= i_start_cw;
          stream_r.job <= i_start_job;
        end
      end
      STATE_RECORD: begin
        stream_r.bits <= bits_per_symbol(job.modulation);
        stream_r.columns <= job.columns;
        stream_r.nb <= i_codes[job.code].columns;
        stream_r.lift <= i_codes[job.code].lift;
        stream_r.slot <= i_start_record.slot;
        stream_r.sc <= i_start_record.sc;
        stream_r.layer <= i_start_record.layer;
        stream_r.range <= range;
        stream_r.last_range <= job.last_range;
        stream_r.layer_mask <= job.layer_mask;
        stream_r.ranges <= job.ranges;
        k0_r <= i_codes[job.code].k0[job.rv];
        ncb_r <= NCB_W'(i_codes[job.code].columns) * NCB_W'(i_codes[job.code].lift);
      end
      STATE_FIRST: begin
        if (divide_done && k0_done) begin
          stream_r.start[0] <= '{column: BG_COL_W'(k0_quotient), offset: OFFSET_W'(k0_remainder)};
        end
      end
      STATE_SECOND: begin
        step_r  <= '{column: BG_COL_W'(divide_quotient), offset: OFFSET_W'(divide_remainder)};
        index_r <= '0;
      end
      STATE_STREAM: begin
        stream_r.start[index_r+1'b1].offset <= carry ? OFFSET_W'(offset_sum - (OFFSET_W + 1)'(stream_r.lift)) :
            OFFSET_W'(offset_sum);
        stream_r.start[index_r+1'b1].column <= column_sum >= (BG_COL_W + 1)'(stream_r.nb) ?
            BG_COL_W'(column_sum - (BG_COL_W + 1)'(stream_r.nb)) : BG_COL_W'(column_sum);
        index_r <= index_r + 1'b1;
      end
      default: ;
    endcase
  end

  assign unused_fields = ^{i_start_record.symbol, job, divide_quotient, k0_quotient, k0_remainder};

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_SIZE |-> stream_r.lift >= LIFT_W'(2) && stream_r.nb >= BG_COL_W'(2));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == STATE_FIRST |-> k0_r < ncb_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == STATE_RECORD |-> job.valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stream_valid && !i_stream_ready |=> o_stream_valid && $stable(
      o_stream
  ));

endmodule
