module bnc_rr_writeback
  import bnc_pkg::*;
  import bnc_decode_pkg::*;
  import bnc_rr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_block_rst_n,
    input code_header_t [NUM_CODES-1:0] i_headers,
    input logic [NUM_ENGINES-1:0] i_writeback_valid,
    output logic [NUM_ENGINES-1:0] o_writeback_ready,
    input writeback_beat_t [NUM_ENGINES-1:0] i_writeback,
    output logic o_harq_wr_req_valid,
    input logic i_harq_wr_req_ready,
    output dma_req_t o_harq_wr_req,
    output logic o_harq_wr_data_valid,
    input logic i_harq_wr_data_ready,
    output dma_wdata_t o_harq_wr_data,
    output harq_range_t [2:0] o_write_ranges
);

  typedef enum logic [2:0] {
    WRITE_IDLE,
    WRITE_OFFER,
    WRITE_SIZE,
    WRITE_REQUEST,
    WRITE_FIRST,
    WRITE_STREAM
  } write_state_e;

  write_state_e state_r;
  logic engine_r;
  logic last_served_r;
  logic [NUM_ENGINES-1:0] offer_r;
  logic request_valid_r;
  logic request_valid_nxt;
  dma_req_t request_r;
  writeback_beat_t held_r;
  logic pick;
  logic pick_engine;
  logic first_take;
  logic stream_take;
  logic beat_valid;
  dma_wdata_t beat;
  logic beat_ready;
  logic data_valid;
  logic data_valid_nxt;
  logic data_valid_port_r;
  logic [NUM_ENGINES-1:0] offer_nxt;
  logic stream_nxt;
  logic engine_nxt;
  logic beat_ready_nxt;
  logic [NUM_ENGINES-1:0] writeback_ready_nxt;
  logic [NUM_ENGINES-1:0] writeback_ready_r;

  // Engine 0 goes first unless it was served last. The ready is a register, so the
  // choice is offered in the next cycle and a stream withdrawn meanwhile is passed over.
  // A new stream waits until the last one has left the output register.
  assign pick = state_r == WRITE_IDLE && i_writeback_valid != '0 && !data_valid;
  assign pick_engine = (i_writeback_valid == 2'b10) ||
      (i_writeback_valid == 2'b11 && !last_served_r);
  assign first_take = state_r == WRITE_OFFER && i_writeback_valid[engine_r];
  assign stream_take = state_r == WRITE_STREAM && i_writeback_valid[engine_r] && beat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WRITE_IDLE;
      last_served_r <= 1'b1;
      offer_r <= '0;
    end else begin
      case (state_r)
        WRITE_IDLE: begin
          if (pick) begin
            state_r <= WRITE_OFFER;
            offer_r[pick_engine] <= 1'b1;
          end
        end
        WRITE_OFFER: begin
          offer_r <= '0;
          if (first_take) begin
            state_r <= WRITE_SIZE;
            last_served_r <= engine_r;
          end else begin
            state_r <= WRITE_IDLE;
          end
        end
        WRITE_SIZE: begin
          state_r <= WRITE_REQUEST;
        end
        WRITE_REQUEST: begin
          if (i_harq_wr_req_ready) begin
            state_r <= WRITE_FIRST;
          end
        end
        WRITE_FIRST: begin
          if (beat_ready) begin
            state_r <= held_r.last ? WRITE_IDLE : WRITE_STREAM;
          end
        end
        default: begin
          if (stream_take && i_writeback[engine_r].last) begin
            state_r <= WRITE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      engine_r <= pick_engine;
    end
    if (first_take) begin
      held_r <= i_writeback[engine_r];
    end
    if (state_r == WRITE_SIZE) begin
      request_r.addr  <= held_r.cmd.harq_out_addr;
      request_r.beats <= harq_beats(i_headers[held_r.cmd.code].ncb);
      request_r.user  <= held_r.cmd.user;
      request_r.job   <= held_r.cmd.job;
    end
  end

  // The engine readies are registered from the next state, with the skid register's
  // ready taken one cycle ahead from its own handshakes.
  always_comb begin
    offer_nxt = offer_r;
    if (pick) begin
      offer_nxt[pick_engine] = 1'b1;
    end else if (state_r == WRITE_OFFER) begin
      offer_nxt = '0;
    end
    stream_nxt = (state_r == WRITE_FIRST && beat_ready && !held_r.last) ||
        (state_r == WRITE_STREAM && !(stream_take && i_writeback[engine_r].last));
    engine_nxt = pick ? pick_engine : engine_r;
    beat_ready_nxt = !(data_valid && !i_harq_wr_data_ready && (!beat_ready || beat_valid));
    writeback_ready_nxt = offer_nxt |
        ({NUM_ENGINES{stream_nxt && beat_ready_nxt}} & (NUM_ENGINES'(1) << engine_nxt));
  end

  // Port handshakes take the block reset in as well, so no gate follows their registers.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writeback_ready_r <= '0;
    end else begin
      writeback_ready_r <= writeback_ready_nxt & {NUM_ENGINES{i_block_rst_n}};
    end
  end

  assign o_writeback_ready = writeback_ready_r;

  assign request_valid_nxt = state_r == WRITE_SIZE ||
      (request_valid_r && !(state_r == WRITE_REQUEST && i_harq_wr_req_ready));

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
    end else begin
      request_valid_r <= i_block_rst_n && request_valid_nxt;
    end
  end

  assign o_harq_wr_req_valid = request_valid_r;
  assign o_harq_wr_req = request_r;

  // data beats, held first beat then the stream, through a skid register
  always_comb begin
    beat_valid = 1'b0;
    beat.data  = held_r.data;
    beat.last  = held_r.last;
    if (state_r == WRITE_FIRST) begin
      beat_valid = 1'b1;
    end else if (state_r == WRITE_STREAM) begin
      beat_valid = i_writeback_valid[engine_r];
      beat.data  = i_writeback[engine_r].data;
      beat.last  = i_writeback[engine_r].last;
    end
  end

  bnc_skid #(
      .WIDTH($bits(dma_wdata_t))
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_valid),
      .o_ready(beat_ready),
      .i_data (beat),
      .o_valid(data_valid),
      .i_ready(i_harq_wr_data_ready),
      .o_data (o_harq_wr_data)
  );

  // The port valid repeats the skid register's output valid, formed from its handshakes
  // with a held skid entry seen as a low ready.
  assign data_valid_nxt = !beat_ready || beat_valid || (data_valid && !i_harq_wr_data_ready);

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_port_r <= 1'b0;
    end else begin
      data_valid_port_r <= i_block_rst_n && data_valid_nxt;
    end
  end

  assign o_harq_wr_data_valid = data_valid_port_r;

  // write-backs not yet taken by the DMA
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      o_write_ranges[engine].valid = i_writeback_valid[engine];
      o_write_ranges[engine].start = i_writeback[engine].cmd.harq_out_addr;
      o_write_ranges[engine].stop = harq_stop(i_writeback[engine].cmd.harq_out_addr,
                                              i_headers[i_writeback[engine].cmd.code].ncb);
    end
    o_write_ranges[2].valid = state_r == WRITE_SIZE || state_r == WRITE_REQUEST;
    o_write_ranges[2].start = held_r.cmd.harq_out_addr;
    o_write_ranges[2].stop  = harq_stop(held_r.cmd.harq_out_addr, i_headers[held_r.cmd.code].ncb);
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_writeback_ready == (offer_r | ({NUM_ENGINES{state_r == WRITE_STREAM && beat_ready}} &
      (NUM_ENGINES'(1) << engine_r))));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_harq_wr_req_valid && !i_harq_wr_req_ready |=> o_harq_wr_req_valid &&
      $stable(
      o_harq_wr_req
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_take |-> i_writeback[engine_r].cmd == held_r.cmd);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_writeback_ready) <= 1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_valid_r == (state_r == WRITE_REQUEST));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_valid_port_r == data_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_harq_wr_data_valid |-> state_r != WRITE_SIZE && state_r != WRITE_REQUEST);

endmodule
