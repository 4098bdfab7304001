module bnc_rr_llr_mem
  import bnc_pkg::*;
  import bnc_rr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [LLR_BANKS-1:0] i_write,
    input bank_addr_t [LLR_BANKS-1:0] i_write_addr,
    input llr_word_t [LLR_BANKS-1:0] i_write_data,
    input logic i_read_valid,
    input logic [LLR_BANK_W-1:0] i_read_bank,
    input bank_addr_t i_read_addr,
    output logic o_read_grant,
    output logic o_read_data_valid,
    output llr_word_t o_read_data
);

  localparam int READ_LATENCY = 2;

  logic [LLR_BANKS-1:0] enable;
  logic [LLR_BANKS-1:0] read;
  bank_addr_t [LLR_BANKS-1:0] addr;
  llr_word_t [LLR_BANKS-1:0] rdata;
  logic [READ_LATENCY-1:0] read_valid_r;
  logic [READ_LATENCY-1:0][LLR_BANK_W-1:0] read_bank_r;

  // writes win every bank conflict
  assign o_read_grant = i_read_valid && !i_write[i_read_bank];

  always_comb begin
    for (int bank = 0; bank < LLR_BANKS; bank++) begin
      read[bank]   = o_read_grant && i_read_bank == LLR_BANK_W'(bank);
      enable[bank] = i_write[bank] || read[bank];
      addr[bank]   = i_write[bank] ? i_write_addr[bank] : i_read_addr;
    end
  end

  for (genvar bank = 0; bank < LLR_BANKS; bank++) begin : g_bank
    bnc_ram_1p #(
        .DEPTH  (BANK_DEPTH),
        .WIDTH  (WORD_W),
        .OUT_REG(1'b1)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (enable[bank]),
        .i_we   (i_write[bank]),
        .i_addr (addr[bank]),
        .i_wdata(i_write_data[bank]),
        .o_rdata(rdata[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
    end else begin
      read_valid_r <= {read_valid_r[READ_LATENCY-2:0], o_read_grant};
    end
  end

  always_ff @(posedge i_clk) begin
    read_bank_r <= {read_bank_r[READ_LATENCY-2:0], i_read_bank};
  end

  assign o_read_data_valid = read_valid_r[READ_LATENCY-1];
  assign o_read_data = rdata[read_bank_r[READ_LATENCY-1]];

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_write & read) == '0);

endmodule
