module bnc_ingress_buffer
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic       [      NUM_ANT-1:0]        i_write_valid,
    input  word_addr_t [      NUM_ANT-1:0]        i_write_addr,
    input  logic       [      NUM_ANT-1:0][127:0] i_write_data,
    output logic       [      NUM_ANT-1:0]        o_write_done,
    input  logic                                  i_read_valid,
    input  logic       [        ANT_W-1:0]        i_read_antenna,
    input  logic       [BUFFER_ADDR_W-1:0]        i_read_addr,
    output logic       [            127:0]        o_read_data
);

  logic [NUM_ANT-1:0][127:0] rdata;
  logic read_r;
  logic [ANT_W-1:0] read_antenna_r;
  logic [127:0] read_data_r;
  logic [NUM_ANT-1:0] read_here;

  // the reader has the port, a waiting word goes in the next free cycle
  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_ram
    assign read_here[antenna] = i_read_valid && i_read_antenna == ANT_W'(antenna);
    assign o_write_done[antenna] = i_write_valid[antenna] && !read_here[antenna];

    bnc_ram_1p #(
        .DEPTH  (BUFFER_WORDS),
        .WIDTH  (128),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (read_here[antenna] || i_write_valid[antenna]),
        .i_we   (!read_here[antenna]),
        .i_addr (read_here[antenna] ? i_read_addr :
                                      i_write_addr[antenna][BUFFER_ADDR_W-1:0]),
        .i_wdata(i_write_data[antenna]),
        .o_rdata(rdata[antenna])
    );
  end

  always_ff @(posedge i_clk) begin
    read_r <= i_read_valid;
    read_antenna_r <= i_read_antenna;
    if (read_r) begin
      read_data_r <= rdata[read_antenna_r];
    end
  end

  assign o_read_data = read_data_r;

  // assertions
  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_check
    // a read never overtakes the write of its own word
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_here[antenna] && i_write_valid[antenna] |->
        i_write_addr[antenna][BUFFER_ADDR_W-1:0] != i_read_addr);
  end

endmodule
