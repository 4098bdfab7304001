module bnc_rr_writeback
  import bnc_pkg::*;
  import bnc_decode_pkg::*;
  import bnc_rr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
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

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_REQUEST,
    WRITE_FIRST,
    WRITE_STREAM
  } write_state_e;

  write_state_e state_r;
  logic engine_r;
  logic last_served_r;
  writeback_beat_t held_r;
  logic pick;
  logic pick_engine;
  logic stream_take;

  // engine 0 goes first unless it was served last
  assign pick = state_r == WRITE_IDLE && i_writeback_valid != '0;
  assign pick_engine = (i_writeback_valid == 2'b10) ||
      (i_writeback_valid == 2'b11 && !last_served_r);

  always_comb begin
    o_writeback_ready = '0;
    if (pick) begin
      o_writeback_ready[pick_engine] = 1'b1;
    end else if (state_r == WRITE_STREAM) begin
      o_writeback_ready[engine_r] = i_harq_wr_data_ready;
    end
    o_writeback_ready = o_writeback_ready & {NUM_ENGINES{i_rst_n}};
  end

  assign stream_take = state_r == WRITE_STREAM && i_writeback_valid[engine_r] &&
      i_harq_wr_data_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WRITE_IDLE;
      last_served_r <= 1'b1;
    end else begin
      case (state_r)
        WRITE_IDLE: begin
          if (pick) begin
            state_r <= WRITE_REQUEST;
            last_served_r <= pick_engine;
          end
        end
        WRITE_REQUEST: begin
          if (i_harq_wr_req_ready) begin
            state_r <= WRITE_FIRST;
          end
        end
        WRITE_FIRST: begin
          if (i_harq_wr_data_ready) begin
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
      held_r   <= i_writeback[pick_engine];
    end
  end

  assign o_harq_wr_req_valid = i_rst_n && state_r == WRITE_REQUEST;
  assign o_harq_wr_req.addr  = held_r.cmd.harq_out_addr;
  assign o_harq_wr_req.beats = harq_beats(i_headers[held_r.cmd.code].ncb);
  assign o_harq_wr_req.user  = held_r.cmd.user;
  assign o_harq_wr_req.job   = held_r.cmd.job;

  always_comb begin
    o_harq_wr_data_valid = 1'b0;
    o_harq_wr_data.data  = held_r.data;
    o_harq_wr_data.last  = held_r.last;
    if (state_r == WRITE_FIRST) begin
      o_harq_wr_data_valid = i_rst_n;
    end else if (state_r == WRITE_STREAM) begin
      o_harq_wr_data_valid = i_rst_n && i_writeback_valid[engine_r];
      o_harq_wr_data.data  = i_writeback[engine_r].data;
      o_harq_wr_data.last  = i_writeback[engine_r].last;
    end
  end

  // write-backs not yet taken by the DMA
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      o_write_ranges[engine].valid = i_writeback_valid[engine];
      o_write_ranges[engine].start = i_writeback[engine].cmd.harq_out_addr;
      o_write_ranges[engine].stop = harq_stop(i_writeback[engine].cmd.harq_out_addr,
                                              i_headers[i_writeback[engine].cmd.code].ncb);
    end
    o_write_ranges[2].valid = state_r == WRITE_REQUEST;
    o_write_ranges[2].start = held_r.cmd.harq_out_addr;
    o_write_ranges[2].stop  = harq_stop(held_r.cmd.harq_out_addr, i_headers[held_r.cmd.code].ncb);
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_harq_wr_req_valid && !i_harq_wr_req_ready |=> o_harq_wr_req_valid &&
      $stable(
      o_harq_wr_req
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_take |-> i_writeback[engine_r].cmd == held_r.cmd);

endmodule
