module bnc_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter bit OUT_REG = 1'b0,
    parameter bit ALWAYS_MACROS = 1'b0
) (
    input logic i_clk,
    input logic i_we,
    input logic [$clog2(DEPTH)-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata,
    input logic i_re,
    input logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] array_rdata;

  // storage, where a read of the address being written returns the old word.
  // The layout build tiles every large array with fakeregfile macros, and every
  // array of an instance that sets ALWAYS_MACROS.
`ifdef BNC_ASAP7_MACROS
  if (ALWAYS_MACROS || DEPTH * WIDTH > bnc_ram_macro_pkg::MACRO_MIN_BITS) begin : g_macros
    bnc_ram_1r1w_macros #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .i_clk  (i_clk),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(array_rdata)
    );
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        array_rdata <= mem[i_raddr];
      end
    end
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      array_rdata <= mem[i_raddr];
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
      read_r <= i_re;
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
    $error("bnc_ram_1r1w needs DEPTH of at least 2");
  end

  if (DEPTH != 2 ** $clog2(DEPTH)) begin : g_addr_check
    localparam int LAST = DEPTH - 1;
    localparam logic [$clog2(DEPTH)-1:0] LAST_ADDRESS = LAST[$clog2(DEPTH)-1:0];

    assert property (@(posedge i_clk) !i_we || i_waddr <= LAST_ADDRESS);
    assert property (@(posedge i_clk) !i_re || i_raddr <= LAST_ADDRESS);
  end

endmodule
