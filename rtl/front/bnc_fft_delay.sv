module bnc_fft_delay #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 40,
    parameter int TAG_W = 2,
    parameter int RAM_MIN_DEPTH = 64
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [TAG_W-1:0] i_tag,
    input  logic [WIDTH-1:0] i_data,
    output logic [TAG_W-1:0] o_tag,
    output logic [WIDTH-1:0] o_data
);

  if (DEPTH < RAM_MIN_DEPTH) begin : g_flops
    logic [TAG_W-1:0] tag_r [DEPTH];
    logic [WIDTH-1:0] data_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int i = 0; i < DEPTH; i++) begin
          tag_r[i] <= '0;
        end
      end else begin
        tag_r[0] <= i_tag;
        for (int i = 1; i < DEPTH; i++) begin
          tag_r[i] <= tag_r[i-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      data_r[0] <= i_data;
      for (int i = 1; i < DEPTH; i++) begin
        data_r[i] <= data_r[i-1];
      end
    end

    assign o_tag  = tag_r[DEPTH-1];
    assign o_data = data_r[DEPTH-1];
  end else begin : g_ram
    // Two single-port banks by address parity. The read runs three entries
    // ahead of the write, so the two never meet in one bank, and the three
    // cycles cover the RAM, its output register and the bank select register.
    localparam int READ_AHEAD = 3;
    localparam int BANK_DEPTH = DEPTH / 2;
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int WORD_W = WIDTH + TAG_W;
    localparam int FILL_W = $clog2(DEPTH + 1);

    typedef logic [ADDR_W-1:0] addr_t;

    addr_t write_addr_r;
    addr_t read_addr;
    logic [1:0] read_bank_r;
    logic [FILL_W-1:0] fill_r;
    logic filled;
    logic [1:0][WORD_W-1:0] bank_rdata;
    logic [WORD_W-1:0] word_r;

    assign read_addr = write_addr_r + addr_t'(READ_AHEAD);
    assign filled = fill_r == FILL_W'(DEPTH);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_addr_r <= '0;
        fill_r <= '0;
      end else begin
        write_addr_r <= write_addr_r + 1'b1;
        if (!filled) begin
          fill_r <= fill_r + 1'b1;
        end
      end
    end

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic write;

      assign write = write_addr_r[0] == 1'(bank);

      bnc_ram_1p #(
          .DEPTH  (BANK_DEPTH),
          .WIDTH  (WORD_W),
          .OUT_REG(1'b1)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (1'b1),
          .i_we   (write),
          .i_addr (write ? write_addr_r[ADDR_W-1:1] : read_addr[ADDR_W-1:1]),
          .i_wdata({i_tag, i_data}),
          .o_rdata(bank_rdata[bank])
      );
    end

    always_ff @(posedge i_clk) begin
      read_bank_r <= {read_bank_r[0], read_addr[0]};
      word_r <= bank_rdata[read_bank_r[1]];
    end

    // the first DEPTH outputs after reset come from unwritten RAM
    assign o_tag  = filled ? word_r[WORD_W-1-:TAG_W] : '0;
    assign o_data = word_r[WIDTH-1:0];

    // assertions
    if (DEPTH != 2 ** ADDR_W || DEPTH < 2 * READ_AHEAD) begin : g_depth_check
      $error("bnc_fft_delay needs a power-of-two DEPTH of at least 8 when it uses RAM");
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_addr[0] != write_addr_r[0]);
  end

endmodule
