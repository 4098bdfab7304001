module bnc_ram_1r1w_macros
  import bnc_ram_macro_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input logic i_clk,
    input logic i_we,
    input logic [$clog2(DEPTH)-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata,
    input logic i_re,
    input logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

  localparam regfile_plan_t PLAN = regfile_plan(DEPTH, WIDTH);
  localparam regfile_shape_e SHAPE = PLAN.shape;
  localparam int FOLD = PLAN.fold;
  localparam int BANKS = PLAN.banks;
  localparam int SLICES = PLAN.slices;
  localparam int MACRO_DEPTH = regfile_size(SHAPE).depth;
  localparam int MACRO_WIDTH = regfile_size(SHAPE).width;
  localparam int ADDRESS_WIDTH = $clog2(DEPTH);
  localparam int LANE_WIDTH = FOLD > 1 ? $clog2(FOLD) : 1;
  localparam int LINE_ADDRESS_WIDTH = FOLD > 1 ? ADDRESS_WIDTH - $clog2(FOLD) : ADDRESS_WIDTH;
  localparam int ROW_WIDTH = $clog2(MACRO_DEPTH);
  localparam int BANK_WIDTH = LINE_ADDRESS_WIDTH > ROW_WIDTH ? LINE_ADDRESS_WIDTH - ROW_WIDTH : 1;
  localparam int LINE_WIDTH = SLICES * MACRO_WIDTH;

  typedef logic [LINE_WIDTH-1:0] line_t;

  logic [LINE_ADDRESS_WIDTH-1:0] write_line_address;
  logic [LINE_ADDRESS_WIDTH-1:0] read_line_address;
  logic [ROW_WIDTH-1:0] write_row;
  logic [ROW_WIDTH-1:0] read_row;
  logic [BANK_WIDTH-1:0] write_bank;
  logic [BANK_WIDTH-1:0] read_bank;
  line_t write_line;
  line_t write_mask;
  line_t read_line[BANKS];
  line_t selected_line;

  // fold: FOLD words share a line and the write mask picks one of them
  if (FOLD > 1) begin : g_fold
    logic [LANE_WIDTH-1:0] write_lane;
    logic [LANE_WIDTH-1:0] read_lane;
    logic [LANE_WIDTH-1:0] read_lane_r;
    logic [FOLD*WIDTH-1:0] folded_mask;

    assign write_lane = i_waddr[LANE_WIDTH-1:0];
    assign read_lane = i_raddr[LANE_WIDTH-1:0];
    assign write_line_address = i_waddr[ADDRESS_WIDTH-1:LANE_WIDTH];
    assign read_line_address = i_raddr[ADDRESS_WIDTH-1:LANE_WIDTH];

    for (genvar lane = 0; lane < FOLD; lane++) begin : g_lane
      assign folded_mask[lane*WIDTH+:WIDTH] = {WIDTH{write_lane == LANE_WIDTH'(lane)}};
    end

    assign write_line = LINE_WIDTH'({FOLD{i_wdata}});
    assign write_mask = LINE_WIDTH'(folded_mask);

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_lane_r <= read_lane;
      end
    end

    assign o_rdata = selected_line[read_lane_r*WIDTH+:WIDTH];
  end else begin : g_unfolded
    assign write_line_address = i_waddr;
    assign read_line_address = i_raddr;
    assign write_line = LINE_WIDTH'(i_wdata);
    assign write_mask = '1;
    assign o_rdata = selected_line[WIDTH-1:0];
  end

  assign write_row = ROW_WIDTH'(write_line_address);
  assign read_row  = ROW_WIDTH'(read_line_address);

  // tiles
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      bnc_ram_fakeregfile #(
          .SHAPE(SHAPE)
      ) u_tile (
          .i_clk  (i_clk),
          .i_we   (i_we && write_bank == BANK_WIDTH'(b)),
          .i_waddr(write_row),
          .i_wdata(write_line[s*MACRO_WIDTH+:MACRO_WIDTH]),
          .i_wmask(write_mask[s*MACRO_WIDTH+:MACRO_WIDTH]),
          .i_re   (i_re && read_bank == BANK_WIDTH'(b)),
          .i_raddr(read_row),
          .o_rdata(read_line[b][s*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // read bank select, changed only on a read as the macros hold their output
  if (BANKS > 1) begin : g_banked
    logic [BANK_WIDTH-1:0] read_bank_r;

    assign write_bank = write_line_address[LINE_ADDRESS_WIDTH-1-:BANK_WIDTH];
    assign read_bank  = read_line_address[LINE_ADDRESS_WIDTH-1-:BANK_WIDTH];

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_bank_r <= read_bank;
      end
    end

    assign selected_line = read_line[read_bank_r];
  end else begin : g_single
    assign write_bank = '0;
    assign read_bank = '0;
    assign selected_line = read_line[0];
  end

  // assertions
  if (LINE_WIDTH < FOLD * WIDTH || BANKS * MACRO_DEPTH * FOLD < DEPTH) begin : g_plan_check
    $error("bnc_ram_1r1w_macros tiling does not cover the array");
  end

endmodule
