module bnc_rr_code_table
  import bnc_pkg::*;
  import bnc_rr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input code_write_t i_code_write,
    output code_header_t [NUM_CODES-1:0] o_headers
);

  localparam int ENTRY_WORDS_W = 9;

  logic [CODE_W-1:0] entry;
  logic [ENTRY_WORDS_W-1:0] offset;
  code_header_t [NUM_CODES-1:0] headers_r;
  logic [NUM_CODES-1:0][NCB_W-1:0] ncb_r;

  assign entry  = i_code_write.word[ENTRY_WORDS_W+:CODE_W];
  assign offset = i_code_write.word[ENTRY_WORDS_W-1:0];

  // header words 0, 2 and 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int code = 0; code < NUM_CODES; code++) begin
        headers_r[code].columns <= '0;
        headers_r[code].lift <= '0;
        headers_r[code].k0 <= '0;
        headers_r[code].ncb <= '0;
      end
    end else if (i_code_write.valid) begin
      case (offset)
        9'd0: begin
          headers_r[entry].columns <= i_code_write.data[13:8];
          headers_r[entry].lift <= i_code_write.data[23:16];
        end
        9'd2: begin
          headers_r[entry].k0[0] <= i_code_write.data[12:0];
          headers_r[entry].k0[1] <= i_code_write.data[28:16];
        end
        9'd3: begin
          headers_r[entry].k0[2] <= i_code_write.data[12:0];
          headers_r[entry].k0[3] <= i_code_write.data[28:16];
        end
        default: ;
      endcase
    end
  end

  // Ncb follows a header write by one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ncb_r <= '0;
    end else begin
      for (int code = 0; code < NUM_CODES; code++) begin
        ncb_r[code] <= NCB_W'(headers_r[code].columns) * NCB_W'(headers_r[code].lift);
      end
    end
  end

  always_comb begin
    for (int code = 0; code < NUM_CODES; code++) begin
      o_headers[code] = headers_r[code];
      o_headers[code].ncb = ncb_r[code];
    end
  end

endmodule
