module tb_lib_arbiter_lane #(
    parameter int N = 4,
    parameter bit [31:0] SEED = 32'h1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  bit   i_saturate,
    output int   o_grants
);

  localparam int INDEX_WIDTH = $clog2(N);

  logic [N-1:0] request = '0;
  logic advance = 1'b0;
  logic [N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_index;

  int next_in_turn = 0;
  int grants = 0;
  int saturated_grants[N];
  int resets = 0;
  bit was_saturated = 1'b0;
  bit [31:0] random_state = SEED;

  bnc_rr_arbiter #(
      .N(N)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_request(request),
      .i_advance(advance),
      .o_grant(grant),
      .o_grant_index(grant_index)
  );

  function automatic bit [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  assign o_grants = grants;

  always @(posedge i_clk) begin
    int winner;
    logic [N-1:0] next_request;

    // reference: first requester at or after the one in turn
    winner = -1;
    for (int offset = 0; offset < N; offset++) begin
      if (winner < 0 && request[(next_in_turn+offset)%N]) begin
        winner = (next_in_turn + offset) % N;
      end
    end
    if (winner < 0 ? grant != '0 : (grant != N'(1) << winner || int'(grant_index) != winner)) begin
      $fatal(1, "arbiter %0d: requests %b, grant %b index %0d, expected %0d", N, request, grant,
             grant_index, winner);
    end

    if (!i_rst_n) begin
      next_in_turn = 0;
      resets++;
    end else if (advance && winner >= 0) begin
      next_in_turn = (winner + 1) % N;
      grants++;
      if (i_saturate) begin
        saturated_grants[winner]++;
      end
    end

    // equal shares when every requester asks in every cycle
    if (was_saturated && !i_saturate) begin
      for (int index = 1; index < N; index++) begin
        if (saturated_grants[index] > saturated_grants[0] + 1 ||
            saturated_grants[index] < saturated_grants[0] - 1) begin
          $fatal(1, "arbiter %0d: unequal shares %0d and %0d", N, saturated_grants[0],
                 saturated_grants[index]);
        end
      end
      $display("arbiter %0d: %0d grants each under saturation", N, saturated_grants[0]);
    end
    was_saturated <= i_saturate;

    // requests stay up until granted, with new ones and a few withdrawals
    next_request = request;
    if (advance && winner >= 0) begin
      next_request[winner] = 1'b0;
    end
    for (int index = 0; index < N; index++) begin
      if (next_random() % 8 == 0) begin
        next_request[index] = 1'b1;
      end else if (next_random() % 64 == 0) begin
        next_request[index] = 1'b0;
      end
    end
    request <= i_saturate ? '1 : next_request;
    advance <= i_saturate || (next_random() % 4 != 0);
  end

  final begin
    $display("arbiter %0d: %0d grants checked, %0d reset cycles", N, grants, resets);
  end

endmodule
