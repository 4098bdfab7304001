module bnc_ram_1p_macros
  import bnc_ram_macro_pkg::*;
#(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32
) (
    input logic i_clk,
    input logic i_read,
    input logic i_write,
    input logic [$clog2(DEPTH)-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  localparam sram_plan_t PLAN = sram_plan(DEPTH, WIDTH);
  localparam sram_shape_e SHAPE = PLAN.shape;
  localparam int BANKS = PLAN.banks;
  localparam int SLICES = PLAN.slices;
  localparam int MACRO_DEPTH = sram_size(SHAPE).depth;
  localparam int MACRO_WIDTH = sram_size(SHAPE).width;
  localparam int ADDRESS_WIDTH = $clog2(DEPTH);
  localparam int ROW_WIDTH = $clog2(MACRO_DEPTH);
  localparam int BANK_WIDTH = ADDRESS_WIDTH > ROW_WIDTH ? ADDRESS_WIDTH - ROW_WIDTH : 1;
  localparam int LINE_WIDTH = SLICES * MACRO_WIDTH;

  typedef logic [LINE_WIDTH-1:0] line_t;

  logic [ROW_WIDTH-1:0] row;
  logic [BANK_WIDTH-1:0] bank;
  line_t write_line;
  line_t read_line[BANKS];
  line_t selected_line;

  assign row = ROW_WIDTH'(i_addr);
  assign write_line = LINE_WIDTH'(i_wdata);

  // tiles
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      bnc_ram_fakeram #(
          .SHAPE(SHAPE)
      ) u_tile (
          .i_clk  (i_clk),
          .i_ce   ((i_read || i_write) && bank == BANK_WIDTH'(b)),
          .i_we   (i_write),
          .i_addr (row),
          .i_wdata(write_line[s*MACRO_WIDTH+:MACRO_WIDTH]),
          .o_rdata(read_line[b][s*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // read bank select. A macro holds its output until its next read, so the
  // select changes only on a read and the wrapper output holds with it.
  if (BANKS > 1) begin : g_banked
    logic [BANK_WIDTH-1:0] read_bank_r;

    assign bank = i_addr[ADDRESS_WIDTH-1-:BANK_WIDTH];

    always_ff @(posedge i_clk) begin
      if (i_read) begin
        read_bank_r <= bank;
      end
    end

    assign selected_line = read_line[read_bank_r];
  end else begin : g_single
    assign bank = '0;
    assign selected_line = read_line[0];
  end

  assign o_rdata = selected_line[WIDTH-1:0];

  // assertions
  if (LINE_WIDTH < WIDTH || BANKS * MACRO_DEPTH < DEPTH) begin : g_plan_check
    $error("bnc_ram_1p_macros tiling does not cover the array");
  end

endmodule
