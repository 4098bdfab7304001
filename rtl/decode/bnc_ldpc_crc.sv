module bnc_ldpc_crc
  import bnc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic [     CRC_W-1:0] i_poly,
    input  logic                  i_valid,
    output logic                  o_ready,
    input  logic [AXI_DATA_W-1:0] i_data,
    input  logic [           7:0] i_bits,
    output logic [     CRC_W-1:0] o_remainder
);

  // bit 0 of a beat goes first, sixteen bits a cycle; a tail of fewer than
  // sixteen goes one bit a cycle so that the wide step needs no bit enables
  localparam int STEP_BITS = 16;
  localparam int COUNT_W = 8;

  logic [CRC_W-1:0] remainder_r;
  logic [AXI_DATA_W-1:0] data_r;
  logic [COUNT_W-1:0] remaining_r;
  logic [CRC_W-1:0] wide;
  logic [CRC_W-1:0] narrow;
  logic wide_step;

  function automatic logic [CRC_W-1:0] step(input logic [CRC_W-1:0] remainder, input logic bit_in,
                                            input logic [CRC_W-1:0] poly);
    logic feedback;
    feedback = remainder[CRC_W-1] ^ bit_in;
    return {remainder[CRC_W-2:0], 1'b0} ^ (feedback ? poly : '0);
  endfunction

  always_comb begin
    wide = remainder_r;
    for (int bit_index = 0; bit_index < STEP_BITS; bit_index++) begin
      wide = step(wide, data_r[bit_index], i_poly);
    end
    narrow = step(remainder_r, data_r[0], i_poly);
  end

  assign wide_step = remaining_r >= COUNT_W'(STEP_BITS);
  assign o_ready = i_rst_n && remaining_r == '0;
  assign o_remainder = remainder_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remainder_r <= '1;
      remaining_r <= '0;
    end else if (i_clear) begin
      remainder_r <= '1;
      remaining_r <= '0;
    end else if (remaining_r != '0) begin
      remainder_r <= wide_step ? wide : narrow;
      remaining_r <= remaining_r - (wide_step ? COUNT_W'(STEP_BITS) : COUNT_W'(1));
    end else if (i_valid) begin
      remaining_r <= i_bits;
    end
  end

  always_ff @(posedge i_clk) begin
    if (remaining_r != '0) begin
      data_r <= wide_step ? data_r >> STEP_BITS : data_r >> 1;
    end else if (i_valid) begin
      data_r <= i_data;
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_ready |-> i_bits != '0 && i_bits <= 8'd128);

endmodule
