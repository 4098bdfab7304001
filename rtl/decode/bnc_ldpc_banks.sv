module bnc_ldpc_banks
  import bnc_pkg::*;
  import bnc_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_load_we,
    input logic    [     BANK_W-1:0] i_load_bank,
    input logic    [COLUMN_ID_W-1:0] i_load_column,
    input column_t                   i_load_data,

    input  logic                      i_decode_re,
    input  logic    [     BANK_W-1:0] i_decode_rbank,
    input  logic    [COLUMN_ID_W-1:0] i_decode_rcolumn,
    output column_t                   o_decode_rdata,

    input logic                      i_decode_we,
    input logic    [     BANK_W-1:0] i_decode_wbank,
    input logic    [COLUMN_ID_W-1:0] i_decode_wcolumn,
    input column_t                   i_decode_wdata,

    input  logic                      i_drain_re,
    input  logic    [     BANK_W-1:0] i_drain_bank,
    input  logic    [COLUMN_ID_W-1:0] i_drain_column,
    output column_t                   o_drain_app,
    output column_t                   o_drain_input
);

  localparam int DEPTH = BG_COLS_MAX;
  localparam int RAM_ADDR_W = $clog2(DEPTH);

  column_t app_rdata[BANKS];
  column_t input_rdata[BANKS];
  logic [BANK_W-1:0] decode_rbank_r;
  logic [BANK_W-1:0] drain_bank_r;
  logic decode_read_r;
  logic drain_read_r;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic load_hit;
    logic decode_write_hit;
    logic decode_read_hit;
    logic drain_read_hit;
    logic app_we;
    logic app_re;
    logic [RAM_ADDR_W-1:0] app_waddr;
    logic [RAM_ADDR_W-1:0] app_raddr;
    column_t app_wdata;

    assign load_hit = i_load_we && i_load_bank == BANK_W'(bank);
    assign decode_write_hit = i_decode_we && i_decode_wbank == BANK_W'(bank);
    assign decode_read_hit = i_decode_re && i_decode_rbank == BANK_W'(bank);
    assign drain_read_hit = i_drain_re && i_drain_bank == BANK_W'(bank);

    // a bank is loading, decoding or draining, never two at once
    assign app_we = load_hit | decode_write_hit;
    assign app_waddr = RAM_ADDR_W'(load_hit ? i_load_column : i_decode_wcolumn);
    assign app_wdata = load_hit ? i_load_data : i_decode_wdata;
    assign app_re = decode_read_hit | drain_read_hit;
    assign app_raddr = RAM_ADDR_W'(decode_read_hit ? i_decode_rcolumn : i_drain_column);

    bnc_ram_1r1w #(
        .DEPTH  (DEPTH),
        .WIDTH  ($bits(column_t)),
        .OUT_REG(1'b0)
    ) u_app (
        .i_clk  (i_clk),
        .i_we   (app_we),
        .i_waddr(app_waddr),
        .i_wdata(app_wdata),
        .i_re   (app_re),
        .i_raddr(app_raddr),
        .o_rdata(app_rdata[bank])
    );

    bnc_ram_1p #(
        .DEPTH  (DEPTH),
        .WIDTH  ($bits(column_t)),
        .OUT_REG(1'b0)
    ) u_input (
        .i_clk  (i_clk),
        .i_en   (load_hit | drain_read_hit),
        .i_we   (load_hit),
        .i_addr (RAM_ADDR_W'(load_hit ? i_load_column : i_drain_column)),
        .i_wdata(i_load_data),
        .o_rdata(input_rdata[bank])
    );

    // assertions
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_hit && decode_write_hit));

    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(decode_read_hit && drain_read_hit));

    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_hit && drain_read_hit));
  end

  // bank select and output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_read_r <= 1'b0;
      drain_read_r  <= 1'b0;
    end else begin
      decode_read_r <= i_decode_re;
      drain_read_r  <= i_drain_re;
    end
  end

  always_ff @(posedge i_clk) begin
    decode_rbank_r <= i_decode_rbank;
    drain_bank_r   <= i_drain_bank;
    if (decode_read_r) begin
      o_decode_rdata <= app_rdata[decode_rbank_r];
    end
    if (drain_read_r) begin
      o_drain_app   <= app_rdata[drain_bank_r];
      o_drain_input <= input_rdata[drain_bank_r];
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_we |-> i_load_column < COLUMN_ID_W'(DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decode_we |-> i_decode_wcolumn < COLUMN_ID_W'(DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decode_re |-> i_decode_rcolumn < COLUMN_ID_W'(DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_re |-> i_drain_column < COLUMN_ID_W'(DEPTH));

endmodule
