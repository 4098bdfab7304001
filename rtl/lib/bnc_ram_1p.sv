module bnc_ram_1p #(
    parameter int DEPTH   = 1024,
    parameter int WIDTH   = 32,
    parameter bit OUT_REG = 1'b0
) (
    input logic i_clk,
    input logic i_en,
    input logic i_we,
    input logic [$clog2(DEPTH)-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  logic read;
  logic [WIDTH-1:0] array_rdata;

  assign read = i_en & ~i_we;

  // storage. The layout build tiles every large array with fakeram macros.
`ifdef BNC_ASAP7_MACROS
  if (DEPTH * WIDTH > bnc_ram_macro_pkg::MACRO_MIN_BITS) begin : g_macros
    bnc_ram_1p_macros #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .i_clk  (i_clk),
        .i_read (read),
        .i_write(i_en & i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(array_rdata)
    );
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (read) begin
        array_rdata <= mem[i_addr];
      end
    end
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem[i_addr] <= i_wdata;
    end
    if (read) begin
      array_rdata <= mem[i_addr];
    end
  end
`endif

  // output register
  if (OUT_REG) begin : g_out_reg
    logic read_r;
    logic [WIDTH-1:0] rdata_r;

    // read_r has no reset because the RAM has no reset port. Before the first
    // read o_rdata is undefined whatever read_r starts at.
    always_ff @(posedge i_clk) begin
      read_r <= read;
      if (read_r) begin
        rdata_r <= array_rdata;
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_direct
    assign o_rdata = array_rdata;
  end

  // assertions
  if (DEPTH < 2) begin : g_depth_check
    $error("bnc_ram_1p needs DEPTH of at least 2");
  end

  if (DEPTH != 2 ** $clog2(DEPTH)) begin : g_addr_check
    localparam int LAST = DEPTH - 1;
    localparam logic [$clog2(DEPTH)-1:0] LAST_ADDRESS = LAST[$clog2(DEPTH)-1:0];

    assert property (@(posedge i_clk) !i_en || i_addr <= LAST_ADDRESS);
  end

endmodule
