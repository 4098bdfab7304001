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
  // do not wait for the unit's reset tree. The output register resets with it.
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
  logic ready_r;
  logic fifo_valid;
  logic fifo_ready;
  llr_beat_t fifo_data;

  // the ready is formed a cycle ahead from the count that the cycle leaves
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ready_r <= 1'b1;
    end else begin
      ready_r <= (COUNT_W + 1)'(in_flight_r) + (COUNT_W + 1)'(out_count) + (COUNT_W + 1)'(accept) -
          (COUNT_W + 1)'(fifo_valid && fifo_ready) < (COUNT_W + 1)'(OUT_DEPTH);
    end
  end

  assign o_ready = port_rst_n && ready_r;
  assign accept = i_valid && o_ready;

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

  // output register, so that the FIFO's read select stays inside the unit
  bnc_skid #(
      .WIDTH($bits(llr_beat_t))
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(port_rst_n),
      .i_valid(fifo_valid),
      .o_ready(fifo_ready),
      .i_data (fifo_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ready_r == ((COUNT_W + 1)'(in_flight_r) + (COUNT_W + 1)'(out_count) < (COUNT_W + 1)'(OUT_DEPTH)));
  assert property (@(posedge i_clk) disable iff (!rst_n) lane_valid[0] |-> push_ready);
  assert property (@(posedge i_clk) disable iff (!rst_n) lane_valid[0] == lane_valid[1]);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

endmodule
