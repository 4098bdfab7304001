module bnc_rr_arbiter #(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [N-1:0] i_request,
    input logic i_advance,
    output logic [N-1:0] o_grant,
    output logic [$clog2(N)-1:0] o_grant_index
);

  localparam int INDEX_WIDTH = $clog2(N);

  // priority_r marks the requesters at or above the next in turn
  logic [N-1:0] priority_r;
  logic [N-1:0] priority_nxt;
  logic [N-1:0] masked;
  logic [N-1:0] candidates;

  assign masked = i_request & priority_r;
  assign candidates = (masked != '0) ? masked : i_request;
  assign o_grant = candidates & (~candidates + 1'b1);

  always_comb begin
    o_grant_index = '0;
    for (int index = 0; index < N; index++) begin
      if (o_grant[index]) begin
        o_grant_index = o_grant_index | index[INDEX_WIDTH-1:0];
      end
    end
  end

  // move past the granted requester
  assign priority_nxt = ~(o_grant | (o_grant - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_r <= '1;
    end else if (i_advance && i_request != '0) begin
      priority_r <= priority_nxt;
    end
  end

  // assertions
  if (N < 2) begin : g_size_check
    $error("bnc_rr_arbiter needs N of at least 2");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & (o_grant - 1'b1)) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_request != '0) == (o_grant != '0));

  // A requester that keeps asking is granted within N advances.
  for (genvar requester = 0; requester < N; requester++) begin : g_fairness
    logic [INDEX_WIDTH:0] passed_over_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_request[requester] || (i_advance && o_grant[requester])) begin
        passed_over_r <= '0;
      end else if (i_advance) begin
        passed_over_r <= passed_over_r + 1'b1;
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_over_r < N[INDEX_WIDTH:0]);
  end

endmodule
