module bnc_demapper
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    output logic o_ready,
    input det_beat_t i_data,
    output logic o_valid,
    input logic i_ready,
    output llr_beat_t o_data
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  // The handshake outputs are gated by a reset copy of their own, so that they
  // do not wait for the unit's reset tree.
  logic port_rst_n;

  bnc_reset_stage u_port_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (port_rst_n)
  );

  localparam int OUT_DEPTH = 16;
  localparam int COUNT_W = $clog2(OUT_DEPTH + 1);

  // The lane pipelines cannot stall, so a beat is accepted only while the
  // output FIFO has room for it and for every beat already in flight.
  logic accept;
  logic [COUNT_W-1:0] in_flight_r;
  logic [COUNT_W-1:0] out_count;
  logic [LLR_LANES-1:0] lane_valid;
  llr_beat_t result;
  logic push_ready;
  logic ready_nxt;
  logic ready_r;
  logic ready_port_r;
  logic fifo_valid;
  logic fifo_ready;
  logic fifo_take;
  llr_beat_t fifo_data;

  // The ready is formed a cycle ahead from the count that the cycle leaves. The port has a copy
  // of its own, because the ready also drives the lane pipelines, and both copies are kept so
  // that synthesis does not merge them.
  assign ready_nxt = (COUNT_W + 1)'(in_flight_r) + (COUNT_W + 1)'(out_count) +
      (COUNT_W + 1)'(accept) - (COUNT_W + 1)'(fifo_take) < (COUNT_W + 1)'(OUT_DEPTH);

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ready_r <= 1'b1;
      ready_port_r <= 1'b1;
    end else begin
      ready_r <= ready_nxt;
      ready_port_r <= ready_nxt;
    end
  end

  assign o_ready = port_rst_n && ready_port_r;
  assign accept = i_valid && rst_n && ready_r;

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_lane
    bnc_demap_lane u_lane (
        .i_clk  (i_clk),
        .i_rst_n(rst_n),
        .i_valid(accept),
        .i_lane (i_data[lane]),
        .o_valid(lane_valid[lane]),
        .o_lane (result[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + COUNT_W'(accept) - COUNT_W'(lane_valid[0]);
    end
  end

  bnc_fifo #(
      .WIDTH  ($bits(llr_beat_t)),
      .DEPTH  (OUT_DEPTH),
      .USE_RAM(1'b0)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(lane_valid[0]),
      .o_push_ready(push_ready),
      .i_push_data (result),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (fifo_ready),
      .o_pop_data  (fifo_data),
      .o_count     (out_count)
  );

  // Output register and skid, so that the FIFO's read select stays inside the unit. The valid
  // has a kept copy for the port, because the register also enables the whole output word.
  logic out_valid_r;
  logic out_valid_port_r;
  logic out_valid_nxt;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic out_load;
  llr_beat_t out_data_r;
  llr_beat_t skid_data_r;

  assign fifo_ready = rst_n && !skid_valid_r;
  assign fifo_take = fifo_valid && fifo_ready;
  assign out_load = !out_valid_r || i_ready;

  always_comb begin
    out_valid_nxt  = out_valid_r;
    skid_valid_nxt = skid_valid_r;
    if (out_load) begin
      out_valid_nxt  = skid_valid_r || fifo_take;
      skid_valid_nxt = 1'b0;
    end else if (fifo_take) begin
      skid_valid_nxt = 1'b1;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_valid_r <= 1'b0;
      out_valid_port_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
      out_valid_port_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      skid_valid_r <= 1'b0;
    end else begin
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && skid_valid_r) begin
      out_data_r <= skid_data_r;
    end else if (out_load && fifo_take) begin
      out_data_r <= fifo_data;
    end
    if (!out_load && fifo_take) begin
      skid_data_r <= fifo_data;
    end
  end

  assign o_valid = port_rst_n && out_valid_port_r;
  assign o_data  = out_data_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ready_r == ((COUNT_W + 1)'(in_flight_r) + (COUNT_W + 1)'(out_count) < (COUNT_W + 1)'(OUT_DEPTH)));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ready_port_r == ready_r && out_valid_port_r == out_valid_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) skid_valid_r |-> out_valid_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) lane_valid[0] |-> push_ready);
  assert property (@(posedge i_clk) disable iff (!rst_n) lane_valid[0] == lane_valid[1]);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

endmodule
