module bnc_ram_fakeregfile
  import bnc_ram_macro_pkg::*;
#(
    parameter regfile_shape_e SHAPE = REGFILE_128X64,
    localparam int DEPTH = regfile_size(SHAPE).depth,
    localparam int WIDTH = regfile_size(SHAPE).width
) (
    input logic i_clk,
    input logic i_we,
    input logic [$clog2(DEPTH)-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata,
    input logic [WIDTH-1:0] i_wmask,
    input logic i_re,
    input logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

  // macro names differ from the house prefix because they are the platform's
  case (SHAPE)
    REGFILE_128X64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk(i_clk),
          .wen_in(i_we),
          .waddr_in(i_waddr),
          .wdata_in(i_wdata),
          .wmask_in(i_wmask),
          .rclk(i_clk),
          .ren_in(i_re),
          .raddr_in(i_raddr),
          .rdata_out(o_rdata)
      );
    end
    REGFILE_64X64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk(i_clk),
          .wen_in(i_we),
          .waddr_in(i_waddr),
          .wdata_in(i_wdata),
          .wmask_in(i_wmask),
          .rclk(i_clk),
          .ren_in(i_re),
          .raddr_in(i_raddr),
          .rdata_out(o_rdata)
      );
    end
    REGFILE_32X46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk(i_clk),
          .wen_in(i_we),
          .waddr_in(i_waddr),
          .wdata_in(i_wdata),
          .wmask_in(i_wmask),
          .rclk(i_clk),
          .ren_in(i_re),
          .raddr_in(i_raddr),
          .rdata_out(o_rdata)
      );
    end
    default:
    begin : g_unknown
      $error("bnc_ram_fakeregfile has no macro for this shape");
    end
  endcase

endmodule
