module bnc_ldpc_code_table
  import bnc_pkg::*;
  import bnc_ldpc_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  code_write_t                  i_code_write,
    output code_header_t [NUM_CODES-1:0] o_headers,
    input  logic                         i_read,
    input  logic         [   CODE_W-1:0] i_read_code,
    input  logic         [  INDEX_W-1:0] i_read_index,
    output circulant_t                   o_circulant
);

  localparam int HEADER_WORD0 = 0;
  localparam int HEADER_WORD1 = 1;

  logic [CODE_W-1:0] write_code;
  logic [ENTRY_WORDS_W-1:0] write_offset;
  logic circulant_write;
  circulant_t circulant_wdata;
  code_header_t [NUM_CODES-1:0] headers_r;

  assign write_code = i_code_write.word[ENTRY_WORDS_W+:CODE_W];
  assign write_offset = i_code_write.word[ENTRY_WORDS_W-1:0];
  assign circulant_write = i_code_write.valid && write_offset[ENTRY_WORDS_W-1];

  assign circulant_wdata.column = i_code_write.data[5:0];
  assign circulant_wdata.row = i_code_write.data[11:8];
  assign circulant_wdata.shift = i_code_write.data[22:16];

  // header words are table contents like the circulant list, so reset keeps
  // them; an entry is only used after the host has written it
  always_ff @(posedge i_clk) begin
    if (i_code_write.valid) begin
      if (write_offset == ENTRY_WORDS_W'(HEADER_WORD0)) begin
        headers_r[write_code].rows <= i_code_write.data[4:0];
        headers_r[write_code].columns <= i_code_write.data[13:8];
        headers_r[write_code].lift <= i_code_write.data[23:16];
      end
      if (write_offset == ENTRY_WORDS_W'(HEADER_WORD1)) begin
        headers_r[write_code].circulants <= i_code_write.data[8:0];
        headers_r[write_code].max_iterations <= i_code_write.data[19:16];
      end
    end
  end

  assign o_headers = headers_r;

  // circulant list
  bnc_ram_1r1w #(
      .DEPTH  (TABLE_DEPTH),
      .WIDTH  ($bits(circulant_t)),
      .OUT_REG(1'b0)
  ) u_circulants (
      .i_clk  (i_clk),
      .i_we   (circulant_write),
      .i_waddr({write_code, write_offset[INDEX_W-1:0]}),
      .i_wdata(circulant_wdata),
      .i_re   (i_read),
      .i_raddr({i_read_code, i_read_index}),
      .o_rdata(o_circulant)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_code_write.valid |-> !$isunknown(
      i_code_write.word
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> !$isunknown(
      {i_read_code, i_read_index}
  ));

endmodule
