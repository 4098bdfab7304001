module bnc_ram_fakeram
  import bnc_ram_macro_pkg::*;
#(
    parameter sram_shape_e SHAPE = FAKERAM_2048X39,
    localparam int DEPTH = sram_size(SHAPE).depth,
    localparam int WIDTH = sram_size(SHAPE).width
) (
    input logic i_clk,
    input logic i_ce,
    input logic i_we,
    input logic [$clog2(DEPTH)-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // macro names differ from the house prefix because they are the platform's
  case (SHAPE)
    FAKERAM_2048X39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk(i_clk),
          .ce_in(i_ce),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(i_wdata),
          .rd_out(o_rdata)
      );
    end
    FAKERAM_256X256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk(i_clk),
          .ce_in(i_ce),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(i_wdata),
          .rd_out(o_rdata)
      );
    end
    FAKERAM_64X256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk(i_clk),
          .ce_in(i_ce),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(i_wdata),
          .rd_out(o_rdata)
      );
    end
    FAKERAM_256X128: begin : g_256x128
      fakeram_256x128 u_macro (
          .clk(i_clk),
          .ce_in(i_ce),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(i_wdata),
          .rd_out(o_rdata)
      );
    end
    FAKERAM_256X64: begin : g_256x64
      fakeram_256x64 u_macro (
          .clk(i_clk),
          .ce_in(i_ce),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(i_wdata),
          .rd_out(o_rdata)
      );
    end
    FAKERAM_128X64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk(i_clk),
          .ce_in(i_ce),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(i_wdata),
          .rd_out(o_rdata)
      );
    end
    default:
    begin : g_unknown
      $error("bnc_ram_fakeram has no macro for this shape");
    end
  endcase

endmodule
