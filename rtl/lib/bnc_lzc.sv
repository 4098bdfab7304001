module bnc_lzc #(
    parameter int WIDTH = 24
) (
    input logic [WIDTH-1:0] i_value,
    output logic [$clog2(WIDTH+1)-1:0] o_count,
    output logic o_all_zero
);

  localparam int LEVELS = $clog2(WIDTH + 1);
  localparam int PADDED = 2 ** LEVELS;
  localparam logic [LEVELS-1:0] COUNT_ONE = {{(LEVELS - 1) {1'b0}}, 1'b1};

  // A one is placed just below the input so that the tree always finds a
  // leading one and an all-zero input counts WIDTH.
  logic [PADDED-1:0] padded;
  logic node_found[LEVELS+1][PADDED];
  logic [LEVELS-1:0] node_count[LEVELS+1][PADDED];

  assign padded = {i_value, 1'b1, {(PADDED - WIDTH - 1) {1'b0}}};

  // pairwise tree, node 0 at the most significant end
  always_comb begin
    for (int node = 0; node < PADDED; node++) begin
      node_found[0][node] = padded[PADDED-1-node];
      node_count[0][node] = '0;
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int node = 0; node < PADDED; node++) begin
        node_found[level][node] = 1'b0;
        node_count[level][node] = '0;
      end
      for (int node = 0; node < (PADDED >> level); node++) begin
        node_found[level][node] = node_found[level-1][2*node] | node_found[level-1][2*node+1];
        if (node_found[level-1][2*node]) begin
          node_count[level][node] = node_count[level-1][2*node];
        end else begin
          node_count[level][node] = node_count[level-1][2*node+1] | (COUNT_ONE << (level - 1));
        end
      end
    end
  end

  assign o_count = node_count[LEVELS][0];
  assign o_all_zero = ~|i_value;

  // assertions
  if (WIDTH < 1) begin : g_width_check
    $error("bnc_lzc needs WIDTH of at least 1");
  end

  always_comb begin
    assert (o_all_zero == (o_count == WIDTH[LEVELS-1:0]));
  end

endmodule
