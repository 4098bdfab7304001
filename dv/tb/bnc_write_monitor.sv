module bnc_write_monitor
  import bnc_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  o_m_axi_awvalid,
    input logic                  i_m_axi_awready,
    input logic [  AXI_ID_W-1:0] o_m_axi_awid,
    input logic [    ADDR_W-1:0] o_m_axi_awaddr,
    input logic [           7:0] o_m_axi_awlen,
    input logic                  o_m_axi_wvalid,
    input logic                  i_m_axi_wready,
    input logic                  o_m_axi_wlast,
    input logic                  i_m_axi_bvalid,
    input logic                  o_m_axi_bready,
    input logic [  AXI_ID_W-1:0] i_m_axi_bid,
    input logic [           1:0] i_m_axi_bresp
);

  int    log_file;
  string outdir;
  int    bursts_owed;
  logic  awvalid_r;

  initial begin
    log_file = 0;
    if ($value$plusargs("outdir=%s", outdir)) begin
      log_file = $fopen({outdir, "/write_log.txt"}, "w");
      $fdisplay(log_file, "# kind time fields, written by bnc_write_monitor");
    end
  end

  final begin
    if (log_file != 0) $fclose(log_file);
  end

  // write bursts whose address was taken and whose last beat was not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bursts_owed <= 0;
      awvalid_r   <= 1'b0;
    end else begin
      bursts_owed <= bursts_owed + int'(o_m_axi_awvalid && i_m_axi_awready) -
          int'(o_m_axi_wvalid && i_m_axi_wready && o_m_axi_wlast);
      awvalid_r <= o_m_axi_awvalid && !i_m_axi_awready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && log_file != 0) begin
      if (o_m_axi_awvalid && !awvalid_r) begin
        $fdisplay(log_file, "AV %0t %0d 0x%0h %0d", $time, o_m_axi_awid, o_m_axi_awaddr,
                  o_m_axi_awlen);
      end
      if (o_m_axi_wvalid && bursts_owed == 0 && !(o_m_axi_awvalid && i_m_axi_awready)) begin
        $fdisplay(log_file, "WE %0t %0d %0d %0d", $time, i_m_axi_wready, o_m_axi_awvalid,
                  o_m_axi_wlast);
      end
      if (o_m_axi_awvalid && i_m_axi_awready) begin
        $fdisplay(log_file, "AW %0t %0d 0x%0h %0d", $time, o_m_axi_awid, o_m_axi_awaddr,
                  o_m_axi_awlen);
      end
      if (i_m_axi_bvalid && o_m_axi_bready) begin
        $fdisplay(log_file, "B %0t %0d %0d", $time, i_m_axi_bid, i_m_axi_bresp);
      end
      $fflush(log_file);
    end
  end

endmodule

bind bnc_top bnc_write_monitor u_write_monitor (.*);
