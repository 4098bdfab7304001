module bnc_reset_stage (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic rst_n_r;

  // kept so that a flat synthesis of several units does not merge the copies
  (* keep *)
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  assign o_rst_n = rst_n_r;

  // assertions
  assert property (@(posedge i_clk) !$isunknown(i_rst_n) |=> !$isunknown(o_rst_n));

endmodule
