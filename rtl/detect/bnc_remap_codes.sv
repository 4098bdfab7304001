module bnc_remap_codes
  import bnc_pkg::*;
  import bnc_remap_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  code_write_t                 i_code_write,
    output remap_code_t [NUM_CODES-1:0] o_codes
);

  localparam int WORD_OFFSET_W = 9;
  localparam logic [WORD_OFFSET_W-1:0] WORD_HEADER = 9'd0;
  localparam logic [WORD_OFFSET_W-1:0] WORD_K0_LOW = 9'd2;
  localparam logic [WORD_OFFSET_W-1:0] WORD_K0_HIGH = 9'd3;

  logic [CODE_W-1:0] code;
  logic [WORD_OFFSET_W-1:0] offset;
  remap_code_t [NUM_CODES-1:0] codes_r;

  assign code   = i_code_write.word[WORD_OFFSET_W+:CODE_W];
  assign offset = i_code_write.word[WORD_OFFSET_W-1:0];

  // table contents survive reset like the engines' own copies
  always_ff @(posedge i_clk) begin
    if (i_code_write.valid) begin
      if (offset == WORD_HEADER) begin
        codes_r[code].columns <= i_code_write.data[13:8];
        codes_r[code].lift <= i_code_write.data[23:16];
      end
      if (offset == WORD_K0_LOW) begin
        codes_r[code].k0[0] <= i_code_write.data[12:0];
        codes_r[code].k0[1] <= i_code_write.data[28:16];
      end
      if (offset == WORD_K0_HIGH) begin
        codes_r[code].k0[2] <= i_code_write.data[12:0];
        codes_r[code].k0[3] <= i_code_write.data[28:16];
      end
    end
  end

  assign o_codes = codes_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_code_write.valid |-> !$isunknown(
      i_code_write.word
  ));

endmodule
