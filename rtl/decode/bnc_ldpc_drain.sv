module bnc_ldpc_drain
  import bnc_pkg::*;
  import bnc_decode_pkg::*;
  import bnc_ldpc_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [CRC_W-1:0] i_crc_poly,

    input  logic                          i_start_valid,
    output logic                          o_start_ready,
    input  logic        [     BANK_W-1:0] i_start_bank,
    input  decode_cmd_t                   i_start_cmd,
    input  logic        [     ROWS_W-1:0] i_start_rows,
    input  logic        [COLUMN_ID_W-1:0] i_start_columns,
    input  logic        [     LIFT_W-1:0] i_start_lift,
    input  logic        [     ITER_W-1:0] i_start_iterations,
    input  logic                          i_start_dropped,
    input  logic        [      BANKS-1:0] i_bank_aborted,
    input  logic                          i_abort_valid,
    input  job_t                          i_abort_job,

    output logic                      o_read,
    output logic    [     BANK_W-1:0] o_read_bank,
    output logic    [COLUMN_ID_W-1:0] o_read_column,
    input  column_t                   i_read_app,
    input  column_t                   i_read_input,

    output logic                         o_wr_req_valid,
    input  logic                         i_wr_req_ready,
    output dma_req_t                     o_wr_req,
    output logic                         o_wr_data_valid,
    input  logic                         i_wr_data_ready,
    output dma_wdata_t                   o_wr_data,
    output logic                         o_writeback_valid,
    input  logic                         i_writeback_ready,
    output writeback_beat_t              o_writeback,
    output logic                         o_extrinsic_valid,
    input  logic                         i_extrinsic_ready,
    output extrinsic_beat_t              o_extrinsic,
    output logic                         o_result_valid,
    input  logic                         i_result_ready,
    output decode_result_t               o_result,
    output logic                         o_done_valid,
    output engine_done_t                 o_done,
    output logic                         o_free_valid,
    output logic            [BANK_W-1:0] o_free_bank
);

  localparam int BITS_W = NCB_W;
  localparam int BEAT_BITS = AXI_DATA_W;
  localparam int BEAT_BYTES = AXI_DATA_W / APP_W;
  localparam int BEAT_BITS_LOG2 = $clog2(BEAT_BITS);
  localparam int BEAT_BYTES_LOG2 = $clog2(BEAT_BYTES);

  typedef enum logic [2:0] {
    STATE_IDLE      = 3'd0,
    STATE_SIZE      = 3'd1,
    STATE_REQUEST   = 3'd2,
    STATE_DATA      = 3'd3,
    STATE_WRITEBACK = 3'd4,
    STATE_EXTRINSIC = 3'd5,
    STATE_RESULT    = 3'd6,
    STATE_DONE      = 3'd7
  } state_e;

  typedef struct packed {
    cw_t  cw;
    job_t job;
  } pass_tag_t;

  state_e state_r;
  state_e state_nxt;
  logic [BANK_W-1:0] bank_r;
  job_t job_r;
  logic publish_r;
  pass_tag_t done_tag_r;
  pass_tag_t result_tag_r;
  pass_tag_t extrinsic_tag_r;
  decode_cmd_t writeback_cmd_r;
  job_t request_job_r;
  addr_t request_addr_r;
  user_t request_user_r;
  logic [BEATS_W-1:0] request_beats_r;
  logic [ROWS_W-1:0] rows_r;
  logic [COLUMN_ID_W-1:0] columns_r;
  logic [LIFT_W-1:0] lift_r;
  logic [ITER_W-1:0] iterations_r;
  logic dropped_r;
  logic crc_ok_r;
  logic harq_written_r;
  logic extrinsic_sent_r;
  logic data_written_r;
  logic aborted;
  logic [BITS_W-1:0] info_bits_r;
  logic [BITS_W-1:0] buffer_bits_r;
  logic [BEATS_W-1:0] beats_r;
  logic [BEATS_W-1:0] beat_r;
  logic started_r;
  logic started_nxt;
  logic aborted_nxt;
  logic withdraw_nxt;
  logic [BITS_W-1:0] info_bits;

  // column reader
  logic [COLUMN_ID_W-1:0] read_column_r;
  logic [COLUMN_ID_W-1:0] read_end;
  logic [COLUMN_ID_W-1:0] taken_r;
  logic reading;
  logic read_issued_r;
  logic column_valid_r;
  logic column_take;
  logic columns_all_taken;

  // data beats and crc
  logic [LANES-1:0] hard;
  logic bit_pack_ready;
  logic bit_beat_valid;
  logic bit_beat_take;
  logic [BEAT_BITS-1:0] bit_beat;
  logic [AXI_DATA_W-1:0] data_beat_r;
  logic dma_pending_r;
  logic crc_pending_r;
  logic data_last_r;
  logic [7:0] crc_bits_r;
  logic crc_ready;
  logic [CRC_W-1:0] crc_remainder;
  logic data_done;

  // write-back and extrinsic beats
  logic byte_pack_ready;
  logic byte_beat_valid;
  logic byte_beat_take;
  logic [BEAT_BYTES-1:0][APP_W-1:0] byte_beat;
  logic writeback_valid_r;
  logic [BEAT_BYTES-1:0][APP_W-1:0] writeback_data_r;
  logic writeback_last_r;
  logic writeback_last_port_r;
  logic writeback_take;
  logic extrinsic_take;
  logic extrinsic_valid_r;
  logic extrinsic_offer_r;
  column_t extrinsic_r;
  logic [COLUMN_ID_W-1:0] extrinsic_column_r;
  logic extrinsic_last_r;
  logic phase_clear;
  logic [LANES-1:0] mask;

  assign aborted = i_bank_aborted[bank_r];

  // The stream and request valids are registers, so the abort that the engine sees in its
  // abort cycle is formed here one cycle early from the abort input and the pass's job.
  assign aborted_nxt = aborted || (i_abort_valid && i_abort_job == job_r);
  assign withdraw_nxt = aborted_nxt && !started_nxt;

  assign mask = lane_mask(lift_r);

  // sequencing
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      STATE_IDLE: begin
        if (i_start_valid) begin
          state_nxt = STATE_SIZE;
        end
      end
      STATE_SIZE: begin
        state_nxt = (dropped_r || aborted) ? STATE_RESULT : STATE_REQUEST;
      end
      STATE_REQUEST: begin
        if (aborted) begin
          state_nxt = STATE_RESULT;
        end else if (i_wr_req_ready) begin
          state_nxt = STATE_DATA;
        end
      end
      STATE_DATA: begin
        if (data_done) begin
          if (aborted) begin
            state_nxt = STATE_RESULT;
          end else if (crc_remainder != '0) begin
            state_nxt = STATE_WRITEBACK;
          end else if (publish_r) begin
            state_nxt = STATE_EXTRINSIC;
          end else begin
            state_nxt = STATE_RESULT;
          end
        end
      end
      STATE_WRITEBACK: begin
        if (aborted && !started_r) begin
          state_nxt = STATE_RESULT;
        end else if (writeback_take && writeback_last_r) begin
          state_nxt = publish_r ? STATE_EXTRINSIC : STATE_RESULT;
        end
      end
      STATE_EXTRINSIC: begin
        if (aborted && !started_r) begin
          state_nxt = STATE_RESULT;
        end else if (extrinsic_take && o_extrinsic.last) begin
          state_nxt = STATE_RESULT;
        end
      end
      STATE_RESULT: begin
        if (i_result_ready) begin
          state_nxt = STATE_DONE;
        end
      end
      default: begin
        state_nxt = STATE_IDLE;
      end
    endcase
  end

  assign o_start_ready = i_rst_n && state_r == STATE_IDLE;
  assign phase_clear   = state_r != state_nxt;
  assign writeback_take = o_writeback_valid && i_writeback_ready;
  assign extrinsic_take = o_extrinsic_valid && i_extrinsic_ready;

  always_comb begin
    started_nxt = started_r;
    if (phase_clear) begin
      started_nxt = 1'b0;
    end else if (writeback_take || extrinsic_take) begin
      started_nxt = 1'b1;
    end
  end

  // A pass aborted on its way to the result reports itself dropped, so the result
  // fields are plain registers by the time it is offered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      started_r <= 1'b0;
      crc_ok_r <= 1'b0;
      harq_written_r <= 1'b0;
      extrinsic_sent_r <= 1'b0;
      data_written_r <= 1'b0;
      o_result_valid <= 1'b0;
      o_done_valid <= 1'b0;
    end else begin
      state_r <= state_nxt;
      started_r <= started_nxt;
      o_result_valid <= state_nxt == STATE_RESULT;
      o_done_valid <= state_nxt == STATE_DONE;
      if (state_r == STATE_IDLE) begin
        crc_ok_r <= 1'b0;
        harq_written_r <= 1'b0;
        extrinsic_sent_r <= 1'b0;
        data_written_r <= 1'b0;
      end
      if (o_wr_req_valid && i_wr_req_ready) begin
        data_written_r <= 1'b1;
      end
      if (state_r == STATE_DATA && data_done && !aborted) begin
        crc_ok_r <= crc_remainder == '0;
      end
      if (state_r == STATE_WRITEBACK && state_nxt != STATE_WRITEBACK && started_r) begin
        harq_written_r <= 1'b1;
      end
      if (extrinsic_take && o_extrinsic.last) begin
        extrinsic_sent_r <= 1'b1;
      end
      if (state_r != STATE_RESULT && state_nxt == STATE_RESULT && aborted) begin
        crc_ok_r <= 1'b0;
      end
    end
  end

  // pass parameters
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start_valid) begin
      job_r     <= i_start_cmd.job;
      publish_r <= i_start_cmd.publish;
    end
  end

  // Each output port that carries the pass's codeword and job takes a copy of
  // its own, because one register would drive five ports, and the write-back
  // port takes the whole command. Synthesis merges registers with the same
  // input unless all are kept.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start_valid) begin
      done_tag_r <= '{cw: i_start_cmd.cw, job: i_start_cmd.job};
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start_valid) begin
      result_tag_r <= '{cw: i_start_cmd.cw, job: i_start_cmd.job};
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start_valid) begin
      extrinsic_tag_r <= '{cw: i_start_cmd.cw, job: i_start_cmd.job};
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start_valid) begin
      writeback_cmd_r <= i_start_cmd;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start_valid) begin
      request_job_r  <= i_start_cmd.job;
      request_addr_r <= i_start_cmd.out_addr;
      request_user_r <= i_start_cmd.user;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start_valid) begin
      bank_r <= i_start_bank;
      rows_r <= i_start_rows;
      columns_r <= i_start_columns;
      lift_r <= i_start_lift;
      iterations_r <= i_start_dropped ? '0 : i_start_iterations;
      dropped_r <= i_start_dropped;
    end
    if (state_r != STATE_RESULT && state_nxt == STATE_RESULT && aborted) begin
      iterations_r <= '0;
      dropped_r <= 1'b1;
    end
    if (state_r == STATE_SIZE) begin
      info_bits_r   <= info_bits;
      buffer_bits_r <= BITS_W'(columns_r) * BITS_W'(lift_r);
    end
  end

  assign info_bits = BITS_W'(columns_r - COLUMN_ID_W'(rows_r)) * BITS_W'(lift_r);

  // beat counts, ceil(K_info / 128) for data and ceil(Ncb / 16) for write-back
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_SIZE) begin
      beats_r <= BEATS_W'((info_bits + BITS_W'(BEAT_BITS - 1)) >> BEAT_BITS_LOG2);
    end else if (state_r == STATE_DATA && state_nxt == STATE_WRITEBACK) begin
      beats_r <= BEATS_W'((buffer_bits_r + BITS_W'(BEAT_BYTES - 1)) >> BEAT_BYTES_LOG2);
    end
  end

  // the request's own copy of the beat count
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_SIZE) begin
      request_beats_r <= BEATS_W'((info_bits + BITS_W'(BEAT_BITS - 1)) >> BEAT_BITS_LOG2);
    end else if (state_r == STATE_DATA && state_nxt == STATE_WRITEBACK) begin
      request_beats_r <= BEATS_W'((buffer_bits_r + BITS_W'(BEAT_BYTES - 1)) >> BEAT_BYTES_LOG2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_clear) begin
      beat_r <= '0;
    end else if ((o_wr_data_valid && i_wr_data_ready) || byte_beat_take) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  // data write request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_req_valid <= 1'b0;
    end else begin
      o_wr_req_valid <= state_nxt == STATE_REQUEST && !aborted_nxt;
    end
  end

  assign o_wr_req = '{
          addr: request_addr_r,
          beats: request_beats_r,
          user: request_user_r,
          job: request_job_r
      };

  // column reader, one column in flight
  assign reading = state_r == STATE_DATA || state_r == STATE_WRITEBACK ||
      (state_r == STATE_EXTRINSIC && !(aborted && !started_r));
  assign read_end = state_r == STATE_DATA ? columns_r - COLUMN_ID_W'(rows_r) : columns_r;
  assign o_read = reading && !phase_clear && read_column_r < read_end && !read_issued_r &&
      (!column_valid_r || column_take);
  assign o_read_bank = bank_r;
  assign o_read_column = read_column_r;
  assign columns_all_taken = taken_r == read_end;

  always_comb begin
    case (state_r)
      STATE_DATA: column_take = column_valid_r && bit_pack_ready;
      STATE_WRITEBACK: column_take = column_valid_r && byte_pack_ready;
      STATE_EXTRINSIC: column_take = column_valid_r && (!extrinsic_valid_r || extrinsic_take);
      default: column_take = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_issued_r  <= 1'b0;
      column_valid_r <= 1'b0;
    end else begin
      read_issued_r <= o_read;
      if (phase_clear) begin
        column_valid_r <= 1'b0;
      end else if (read_issued_r) begin
        column_valid_r <= 1'b1;
      end else if (column_take) begin
        column_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_clear) begin
      read_column_r <= '0;
      taken_r <= '0;
    end else begin
      if (o_read) begin
        read_column_r <= read_column_r + 1'b1;
      end
      if (column_take) begin
        taken_r <= taken_r + 1'b1;
      end
    end
  end

  // hard decisions into data beats
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      hard[lane] = i_read_app[lane][APP_W-1];
    end
  end

  bnc_ldpc_packer #(
      .LANE_W    (1),
      .BEAT_LANES(BEAT_BITS)
  ) u_bit_packer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(phase_clear),
      .i_valid(state_r == STATE_DATA && column_valid_r),
      .o_ready(bit_pack_ready),
      .i_data (hard),
      .i_count(lift_r),
      .i_flush(columns_all_taken),
      .o_valid(bit_beat_valid),
      .i_ready(bit_beat_take),
      .o_data (bit_beat)
  );

  assign bit_beat_take = state_r == STATE_DATA && !dma_pending_r && !crc_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_pending_r <= 1'b0;
      crc_pending_r <= 1'b0;
    end else if (phase_clear) begin
      dma_pending_r <= 1'b0;
      crc_pending_r <= 1'b0;
    end else if (bit_beat_valid && bit_beat_take) begin
      dma_pending_r <= 1'b1;
      crc_pending_r <= 1'b1;
    end else begin
      if (o_wr_data_valid && i_wr_data_ready) begin
        dma_pending_r <= 1'b0;
      end
      if (crc_pending_r && crc_ready) begin
        crc_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bit_beat_valid && bit_beat_take) begin
      data_beat_r <= bit_beat;
      data_last_r <= beat_r == beats_r - 1'b1;
      crc_bits_r <= beat_r == beats_r - 1'b1
          ? 8'(info_bits_r - (BITS_W'(beats_r - 1'b1) << BEAT_BITS_LOG2)) : 8'(BEAT_BITS);
    end
  end

  assign o_wr_data_valid = dma_pending_r;
  assign o_wr_data = '{data: data_beat_r, last: data_last_r};

  bnc_ldpc_crc u_crc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (state_r == STATE_REQUEST),
      .i_poly     (i_crc_poly),
      .i_valid    (state_r == STATE_DATA && crc_pending_r),
      .o_ready    (crc_ready),
      .i_data     (data_beat_r),
      .i_bits     (crc_bits_r),
      .o_remainder(crc_remainder)
  );

  assign data_done = beat_r == beats_r && !crc_pending_r && crc_ready;

  // write-back bytes
  bnc_ldpc_packer #(
      .LANE_W    (APP_W),
      .BEAT_LANES(BEAT_BYTES)
  ) u_byte_packer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(phase_clear),
      .i_valid(state_r == STATE_WRITEBACK && column_valid_r),
      .o_ready(byte_pack_ready),
      .i_data (i_read_input),
      .i_count(lift_r),
      .i_flush(columns_all_taken),
      .o_valid(byte_beat_valid),
      .i_ready(state_r == STATE_WRITEBACK && (!writeback_valid_r || writeback_take)),
      .o_data (byte_beat)
  );

  // write-back output register
  assign byte_beat_take = state_r == STATE_WRITEBACK && byte_beat_valid &&
      (!writeback_valid_r || writeback_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writeback_valid_r <= 1'b0;
    end else if (phase_clear || withdraw_nxt) begin
      writeback_valid_r <= 1'b0;
    end else if (byte_beat_take) begin
      writeback_valid_r <= 1'b1;
    end else if (writeback_take) begin
      writeback_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (byte_beat_take) begin
      writeback_data_r <= byte_beat;
    end
  end

  // the last flag drives the sequencing as well, so the port has a kept copy
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (byte_beat_take) begin
      writeback_last_r <= beat_r == beats_r - 1'b1;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (byte_beat_take) begin
      writeback_last_port_r <= beat_r == beats_r - 1'b1;
    end
  end

  assign o_writeback_valid = writeback_valid_r;
  assign o_writeback = '{
          cmd: writeback_cmd_r,
          last: writeback_last_port_r,
          data: writeback_data_r
      };

  // extrinsic values
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extrinsic_valid_r <= 1'b0;
    end else if (phase_clear) begin
      extrinsic_valid_r <= 1'b0;
    end else if (state_r == STATE_EXTRINSIC && column_take) begin
      extrinsic_valid_r <= 1'b1;
    end else if (extrinsic_take) begin
      extrinsic_valid_r <= 1'b0;
    end
  end

  // the offer is withdrawn in the abort cycle of a stream that has not started
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extrinsic_offer_r <= 1'b0;
    end else if (phase_clear || withdraw_nxt) begin
      extrinsic_offer_r <= 1'b0;
    end else if (state_r == STATE_EXTRINSIC && column_take) begin
      extrinsic_offer_r <= 1'b1;
    end else if (extrinsic_take) begin
      extrinsic_offer_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_EXTRINSIC && column_take) begin
      for (int lane = 0; lane < LANES; lane++) begin
        extrinsic_r[lane] <= mask[lane] ? saturate(
            $signed(
                {i_read_app[lane][APP_W-1], i_read_app[lane]}
            ) - $signed(
                {i_read_input[lane][APP_W-1], i_read_input[lane]})
        ) : '0;
      end
      extrinsic_column_r <= taken_r;
      extrinsic_last_r   <= taken_r == columns_r - 1'b1;
    end
  end

  assign o_extrinsic = '{
          cw: extrinsic_tag_r.cw,
          job: extrinsic_tag_r.job,
          column: extrinsic_column_r,
          last: extrinsic_last_r,
          extrinsic: extrinsic_r
      };
  assign o_extrinsic_valid = extrinsic_offer_r;

  // result and done
  assign o_result = '{
          cw: result_tag_r.cw,
          job: result_tag_r.job,
          engine: 1'(ENGINE),
          crc_ok: crc_ok_r,
          dropped: dropped_r,
          iterations: iterations_r,
          data_written: data_written_r,
          harq_written: harq_written_r,
          extrinsic_sent: extrinsic_sent_r
      };

  assign o_done = '{cw: done_tag_r.cw, job: done_tag_r.job, engine: 1'(ENGINE)};
  assign o_free_valid = state_r == STATE_DONE;
  assign o_free_bank = bank_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> aborted || (o_wr_req_valid && $stable(
      o_wr_req
  )));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_writeback_valid && !i_writeback_ready |=>
      (aborted && !started_r) || (o_writeback_valid && $stable(
      o_writeback
  )));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_extrinsic_valid && !i_extrinsic_ready |=>
      (aborted && !started_r) || (o_extrinsic_valid && $stable(
      o_extrinsic
  )));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_DATA |-> beat_r <= beats_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) dma_pending_r |-> state_r == STATE_DATA);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> state_r == STATE_REQUEST && !aborted);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_writeback_valid |-> state_r == STATE_WRITEBACK && !(aborted && !started_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_extrinsic_valid |-> extrinsic_valid_r && !(aborted && !started_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && i_wr_data_ready && o_wr_data.last |-> beat_r == beats_r - 1'b1);

endmodule
