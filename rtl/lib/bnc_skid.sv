module bnc_skid #(
    parameter int WIDTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    output logic o_ready,
    input logic [WIDTH-1:0] i_data,
    output logic o_valid,
    input logic i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic out_valid_r;
  logic out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic accept;
  logic load_from_input;
  logic load_from_skid;
  logic load_skid;

  // handshakes, held low while i_rst_n is low
  assign o_ready = ~skid_valid_r & i_rst_n;
  assign o_valid = out_valid_r & i_rst_n;
  assign o_data  = out_data_r;
  assign accept  = i_valid & o_ready;

  always_comb begin
    out_valid_nxt = out_valid_r;
    skid_valid_nxt = skid_valid_r;
    load_from_input = 1'b0;
    load_from_skid = 1'b0;
    load_skid = 1'b0;

    if (!out_valid_r || i_ready) begin
      if (skid_valid_r) begin
        load_from_skid = 1'b1;
        out_valid_nxt  = 1'b1;
        skid_valid_nxt = 1'b0;
      end else begin
        load_from_input = accept;
        out_valid_nxt   = accept;
      end
    end else if (accept) begin
      load_skid = 1'b1;
      skid_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_from_skid) begin
      out_data_r <= skid_data_r;
    end else if (load_from_input) begin
      out_data_r <= i_data;
    end
    if (load_skid) begin
      skid_data_r <= i_data;
    end
  end

  // assertions
  logic stalled;
  logic stalled_r;
  logic accept_r;
  logic [WIDTH-1:0] data_last_r;

  assign stalled = o_valid & ~i_ready;

  always_ff @(posedge i_clk) begin
    stalled_r <= stalled;
    accept_r <= accept;
    data_last_r <= o_data;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !skid_valid_r || out_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stalled_r || o_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stalled_r || o_data == data_last_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accept_r || out_valid_r);

endmodule
