module tb_top;

  localparam int unsigned HALF_PERIOD = 1302;
  localparam int unsigned ANTENNAS = 4;
  localparam int unsigned SAMPLE_WIDTH = 32;
  localparam int unsigned LITE_ADDR_WIDTH = 16;
  localparam int unsigned LITE_DATA_WIDTH = 32;
  localparam int unsigned AXI_ADDR_WIDTH = 40;
  localparam int unsigned AXI_DATA_WIDTH = 128;
  localparam int unsigned AXI_ID_WIDTH = 4;
  localparam int unsigned START_RESET_CYCLES = 16;
  localparam int unsigned PROBE_TIMEOUT = 1000;
  localparam logic [LITE_ADDR_WIDTH-1:0] CTRL_ADDRESS = 'h0004;
  localparam int unsigned ENABLE_SLACK = 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [AXI_ADDR_WIDTH-1:0] MEMORY_TOP = '1;
  localparam int unsigned MEMORY_WRITES = 32;
  localparam int unsigned MEMORY_READS = 16;
  localparam int unsigned STREAM_BURSTS = 8;
  localparam int unsigned MAX_BEATS = 16;
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] BURST_CACHE = 4'b0011;

  logic                                                      clk;
  logic                                                      rst_n;
  logic                                                      block_rst_n;
  longint unsigned                                           cycle;

  // antennas
  logic            [         ANTENNAS-1:0]                   ant_tvalid;
  logic            [         ANTENNAS-1:0][SAMPLE_WIDTH-1:0] ant_tdata;
  logic            [         ANTENNAS-1:0]                   ant_tuser;
  logic            [         ANTENNAS-1:0]                   ant_tready;
  logic            [         ANTENNAS-1:0]                   ant_busy;
  logic            [         ANTENNAS-1:0]                   ant_done;
  logic            [         ANTENNAS-1:0][            31:0] ant_offered;
  logic            [         ANTENNAS-1:0][            31:0] ant_lost;

  // host port
  logic                                                      s_axil_awvalid;
  logic                                                      s_axil_awready;
  logic            [  LITE_ADDR_WIDTH-1:0]                   s_axil_awaddr;
  logic            [                  2:0]                   s_axil_awprot;
  logic                                                      s_axil_wvalid;
  logic                                                      s_axil_wready;
  logic            [  LITE_DATA_WIDTH-1:0]                   s_axil_wdata;
  logic            [LITE_DATA_WIDTH/8-1:0]                   s_axil_wstrb;
  logic                                                      s_axil_bvalid;
  logic                                                      s_axil_bready;
  logic            [                  1:0]                   s_axil_bresp;
  logic                                                      s_axil_arvalid;
  logic                                                      s_axil_arready;
  logic            [  LITE_ADDR_WIDTH-1:0]                   s_axil_araddr;
  logic            [                  2:0]                   s_axil_arprot;
  logic                                                      s_axil_rvalid;
  logic                                                      s_axil_rready;
  logic            [  LITE_DATA_WIDTH-1:0]                   s_axil_rdata;
  logic            [                  1:0]                   s_axil_rresp;

  // memory port
  logic                                                      m_axi_awvalid;
  logic                                                      m_axi_awready;
  logic            [     AXI_ID_WIDTH-1:0]                   m_axi_awid;
  logic            [   AXI_ADDR_WIDTH-1:0]                   m_axi_awaddr;
  logic            [                  7:0]                   m_axi_awlen;
  logic            [                  2:0]                   m_axi_awsize;
  logic            [                  1:0]                   m_axi_awburst;
  logic            [                  3:0]                   m_axi_awcache;
  logic            [                  2:0]                   m_axi_awprot;
  logic                                                      m_axi_wvalid;
  logic                                                      m_axi_wready;
  logic            [   AXI_DATA_WIDTH-1:0]                   m_axi_wdata;
  logic            [ AXI_DATA_WIDTH/8-1:0]                   m_axi_wstrb;
  logic                                                      m_axi_wlast;
  logic                                                      m_axi_bvalid;
  logic                                                      m_axi_bready;
  logic            [     AXI_ID_WIDTH-1:0]                   m_axi_bid;
  logic            [                  1:0]                   m_axi_bresp;
  logic                                                      m_axi_arvalid;
  logic                                                      m_axi_arready;
  logic            [     AXI_ID_WIDTH-1:0]                   m_axi_arid;
  logic            [   AXI_ADDR_WIDTH-1:0]                   m_axi_araddr;
  logic            [                  7:0]                   m_axi_arlen;
  logic            [                  2:0]                   m_axi_arsize;
  logic            [                  1:0]                   m_axi_arburst;
  logic            [                  3:0]                   m_axi_arcache;
  logic            [                  2:0]                   m_axi_arprot;
  logic                                                      m_axi_rvalid;
  logic                                                      m_axi_rready;
  logic            [     AXI_ID_WIDTH-1:0]                   m_axi_rid;
  logic            [   AXI_DATA_WIDTH-1:0]                   m_axi_rdata;
  logic            [                  1:0]                   m_axi_rresp;
  logic                                                      m_axi_rlast;

  logic                                                      irq_completion;
  logic                                                      irq_error;
  logic                                                      irq_frame;
  logic                                                      progress;

  // test settings
  string                                                     outdir;
  int unsigned                                               seed;
  longint unsigned                                           reset_at;
  int unsigned                                               reset_cycles;
  logic            [  LITE_ADDR_WIDTH-1:0]                   reset_probe;
  bit                                                        reset_write_on;
  logic            [  LITE_DATA_WIDTH-1:0]                   reset_write;
  bit                                                        reset_check_on;
  logic            [  LITE_DATA_WIDTH-1:0]                   reset_probe_data;
  int unsigned                                               ant_period;
  int unsigned                                               ant_jitter;
  int unsigned                                               max_lost;
  int unsigned                                               drain_cycles;
  longint unsigned                                           watchdog_limit;
  int unsigned                                               axi_interleave;
  int unsigned                                               mem_strict;
  int unsigned                                               mem_ready;
  int unsigned                                               mem_b_delay;
  int unsigned                                               mem_b_hold;
  int unsigned                                               dropped_pushes;
  int                                                        expect_reads;
  int unsigned                                               read_bursts;
  int unsigned                                               early_write_data;
  int unsigned                                               early_write_beats;
  int unsigned                                               reset_open;
  int unsigned                                               reset_host;
  int unsigned                                               reset_align;

  bit                                                        antennas_go;
  bit              [         ANTENNAS-1:0]                   antenna_finished;
  int unsigned                                               lost_in_operation [ANTENNAS];
  int unsigned                                               lost_after_reset  [ANTENNAS];
  bit                                                        reset_done;
  bit                                                        probe_pending;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  bnc_top u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ant_tvalid    (ant_tvalid),
      .i_ant_tdata     (ant_tdata),
      .i_ant_tuser     (ant_tuser),
      .o_ant_tready    (ant_tready),
      .i_s_axil_awvalid(s_axil_awvalid),
      .o_s_axil_awready(s_axil_awready),
      .i_s_axil_awaddr (s_axil_awaddr),
      .i_s_axil_awprot (s_axil_awprot),
      .i_s_axil_wvalid (s_axil_wvalid),
      .o_s_axil_wready (s_axil_wready),
      .i_s_axil_wdata  (s_axil_wdata),
      .i_s_axil_wstrb  (s_axil_wstrb),
      .o_s_axil_bvalid (s_axil_bvalid),
      .i_s_axil_bready (s_axil_bready),
      .o_s_axil_bresp  (s_axil_bresp),
      .i_s_axil_arvalid(s_axil_arvalid),
      .o_s_axil_arready(s_axil_arready),
      .i_s_axil_araddr (s_axil_araddr),
      .i_s_axil_arprot (s_axil_arprot),
      .o_s_axil_rvalid (s_axil_rvalid),
      .i_s_axil_rready (s_axil_rready),
      .o_s_axil_rdata  (s_axil_rdata),
      .o_s_axil_rresp  (s_axil_rresp),
      .o_m_axi_awvalid (m_axi_awvalid),
      .i_m_axi_awready (m_axi_awready),
      .o_m_axi_awid    (m_axi_awid),
      .o_m_axi_awaddr  (m_axi_awaddr),
      .o_m_axi_awlen   (m_axi_awlen),
      .o_m_axi_awsize  (m_axi_awsize),
      .o_m_axi_awburst (m_axi_awburst),
      .o_m_axi_awcache (m_axi_awcache),
      .o_m_axi_awprot  (m_axi_awprot),
      .o_m_axi_wvalid  (m_axi_wvalid),
      .i_m_axi_wready  (m_axi_wready),
      .o_m_axi_wdata   (m_axi_wdata),
      .o_m_axi_wstrb   (m_axi_wstrb),
      .o_m_axi_wlast   (m_axi_wlast),
      .i_m_axi_bvalid  (m_axi_bvalid),
      .o_m_axi_bready  (m_axi_bready),
      .i_m_axi_bid     (m_axi_bid),
      .i_m_axi_bresp   (m_axi_bresp),
      .o_m_axi_arvalid (m_axi_arvalid),
      .i_m_axi_arready (m_axi_arready),
      .o_m_axi_arid    (m_axi_arid),
      .o_m_axi_araddr  (m_axi_araddr),
      .o_m_axi_arlen   (m_axi_arlen),
      .o_m_axi_arsize  (m_axi_arsize),
      .o_m_axi_arburst (m_axi_arburst),
      .o_m_axi_arcache (m_axi_arcache),
      .o_m_axi_arprot  (m_axi_arprot),
      .i_m_axi_rvalid  (m_axi_rvalid),
      .o_m_axi_rready  (m_axi_rready),
      .i_m_axi_rid     (m_axi_rid),
      .i_m_axi_rdata   (m_axi_rdata),
      .i_m_axi_rresp   (m_axi_rresp),
      .i_m_axi_rlast   (m_axi_rlast),
      .o_irq_completion(irq_completion),
      .o_irq_error     (irq_error),
      .o_irq_frame     (irq_frame)
  );

  // antenna drivers
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_antenna
    bnc_ant_driver #(
        .SEED(101)
    ) u_driver (
        .i_clk          (clk),
        .i_tready       (ant_tready[a]),
        .o_tvalid       (ant_tvalid[a]),
        .o_tdata        (ant_tdata[a]),
        .o_tuser        (ant_tuser[a]),
        .o_busy         (ant_busy[a]),
        .o_done         (ant_done[a]),
        .o_offered_count(ant_offered[a]),
        .o_lost_count   (ant_lost[a])
    );

    // The streams are aligned to the sample, so all four start on one edge and share one
    // seed, which gives them the same jitter when their files have the same layout.
    initial begin
      wait (antennas_go);
      u_driver.reseed(seed * 8);
      u_driver.set_timing(ant_period, ant_jitter);
      u_driver.start($sformatf("%s/ant%0d.hex", outdir, a));
      u_driver.wait_done();
      antenna_finished[a] = 1;
    end
  end

  bnc_axil_host #(
      .SEED      (7),
      .ADDR_WIDTH(LITE_ADDR_WIDTH),
      .DATA_WIDTH(LITE_DATA_WIDTH)
  ) u_host (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_awvalid    (s_axil_awvalid),
      .i_awready    (s_axil_awready),
      .o_awaddr     (s_axil_awaddr),
      .o_awprot     (s_axil_awprot),
      .o_wvalid     (s_axil_wvalid),
      .i_wready     (s_axil_wready),
      .o_wdata      (s_axil_wdata),
      .o_wstrb      (s_axil_wstrb),
      .i_bvalid     (s_axil_bvalid),
      .o_bready     (s_axil_bready),
      .i_bresp      (s_axil_bresp),
      .o_arvalid    (s_axil_arvalid),
      .i_arready    (s_axil_arready),
      .o_araddr     (s_axil_araddr),
      .o_arprot     (s_axil_arprot),
      .i_rvalid     (s_axil_rvalid),
      .o_rready     (s_axil_rready),
      .i_rdata      (s_axil_rdata),
      .i_rresp      (s_axil_rresp),
      .i_event_valid(m_axi_awvalid && m_axi_awready),
      .i_event_value(64'(m_axi_awaddr)),
      .i_pins       ({5'b0, irq_frame, irq_error, irq_completion})
  );

  bnc_axi_mem #(
      .SEED      (13),
      .ADDR_WIDTH(AXI_ADDR_WIDTH),
      .DATA_WIDTH(AXI_DATA_WIDTH),
      .ID_WIDTH  (AXI_ID_WIDTH),
      .MAX_WRITES(MEMORY_WRITES),
      .MAX_READS (MEMORY_READS)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(m_axi_awvalid),
      .o_awready(m_axi_awready),
      .i_awid   (m_axi_awid),
      .i_awaddr (m_axi_awaddr),
      .i_awlen  (m_axi_awlen),
      .i_awsize (m_axi_awsize),
      .i_awburst(m_axi_awburst),
      .i_awcache(m_axi_awcache),
      .i_awprot (m_axi_awprot),
      .i_wvalid (m_axi_wvalid),
      .o_wready (m_axi_wready),
      .i_wdata  (m_axi_wdata),
      .i_wstrb  (m_axi_wstrb),
      .i_wlast  (m_axi_wlast),
      .o_bvalid (m_axi_bvalid),
      .i_bready (m_axi_bready),
      .o_bid    (m_axi_bid),
      .o_bresp  (m_axi_bresp),
      .i_arvalid(m_axi_arvalid),
      .o_arready(m_axi_arready),
      .i_arid   (m_axi_arid),
      .i_araddr (m_axi_araddr),
      .i_arlen  (m_axi_arlen),
      .i_arsize (m_axi_arsize),
      .i_arburst(m_axi_arburst),
      .i_arcache(m_axi_arcache),
      .i_arprot (m_axi_arprot),
      .o_rvalid (m_axi_rvalid),
      .i_rready (m_axi_rready),
      .o_rid    (m_axi_rid),
      .o_rdata  (m_axi_rdata),
      .o_rresp  (m_axi_rresp),
      .o_rlast  (m_axi_rlast)
  );

  // the host polls while it waits, so a register read is no progress, or a hang under polling
  // would never trip the watchdog
  assign progress = (s_axil_bvalid && s_axil_bready) || (ant_tvalid & ant_tready) != '0 ||
      (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
      (m_axi_bvalid && m_axi_bready) || (m_axi_arvalid && m_axi_arready) ||
      (m_axi_rvalid && m_axi_rready);

  bnc_watchdog #(
      .LIMIT(200000)
  ) u_watchdog (
      .i_clk (clk),
      .i_kick(progress)
  );

  bnc_job_tracker #(
      .LITE_ADDR_WIDTH(LITE_ADDR_WIDTH),
      .LITE_DATA_WIDTH(LITE_DATA_WIDTH),
      .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
      .AXI_ID_WIDTH   (AXI_ID_WIDTH)
  ) u_jobs (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lite_awvalid(s_axil_awvalid),
      .i_lite_awready(s_axil_awready),
      .i_lite_awaddr (s_axil_awaddr),
      .i_lite_wdata  (s_axil_wdata),
      .i_lite_arvalid(s_axil_arvalid),
      .i_lite_arready(s_axil_arready),
      .i_lite_araddr (s_axil_araddr),
      .i_lite_rvalid (s_axil_rvalid),
      .i_lite_rready (s_axil_rready),
      .i_lite_rdata  (s_axil_rdata),
      .i_lite_rresp  (s_axil_rresp),
      .i_mem_awvalid (m_axi_awvalid),
      .i_mem_awready (m_axi_awready),
      .i_mem_awid    (m_axi_awid),
      .i_mem_awaddr  (m_axi_awaddr),
      .i_mem_awlen   (m_axi_awlen),
      .i_ant_tready  (ant_tready),
      .i_mem_bvalid  (m_axi_bvalid),
      .i_mem_bready  (m_axi_bready),
      .i_mem_bid     (m_axi_bid)
  );

  bnc_irq_monitor u_irq (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_irq_completion(irq_completion),
      .i_irq_error     (irq_error),
      .i_irq_frame     (irq_frame)
  );

  // The block registers i_rst_n once, so it is in reset from the cycle after i_rst_n falls to
  // the cycle after it rises, and the port handshakes also follow i_rst_n itself. Cycle 0 of the
  // run is not checked, because that register has not been loaded yet.
  initial block_rst_n = 1'b1;
  always @(posedge clk) block_rst_n <= rst_n;

  // ports idle in reset
  always @(posedge clk) begin
    if ((!block_rst_n || !rst_n) &&
        (ant_tready != '0 || s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
         s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready ||
         m_axi_rready || irq_completion || irq_error || irq_frame))
      $fatal(1, "port not idle in reset at cycle %0d", cycle);
  end

  // Samples lost after a mid-run reset are not checked, because CTRL.ENABLE is clear again
  // until the script after the reset sets it.
  always @(posedge clk) begin
    for (int a = 0; a < ANTENNAS; a++) begin
      if (block_rst_n && ant_tvalid[a] && !ant_tready[a]) begin
        if (reset_done) lost_after_reset[a]++;
        else lost_in_operation[a]++;
      end
    end
  end

  function automatic bit file_exists(input string path);
    int file;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    $fclose(file);
    return 1;
  endfunction

  // reset in mid-traffic
  task automatic reset_in_traffic();
    logic        [LITE_DATA_WIDTH-1:0] data;
    logic        [                1:0] resp;
    int unsigned                       phase;
    bit                                aligned;
    while (cycle < reset_at) @(posedge clk);

    // With +reset_open, reset waits for a memory burst in flight, and with +reset_host for a host
    // request. With +reset_align, it is placed so that antenna 0 offers a sample in the cycle after
    // i_rst_n rises.
    aligned = 0;
    while (!aligned) begin
      if (reset_open != 0) while (u_mem.outstanding() == 0) @(posedge clk);
      // a host request must have been offered for a whole cycle, so the block has seen it
      if (reset_host != 0) begin
        while (!(s_axil_arvalid || s_axil_awvalid)) @(posedge clk);
        @(posedge clk);
      end
      aligned = 1;
      if (reset_align != 0) begin
        do @(posedge clk); while (!ant_tvalid[0]);
        phase = 0;
        while ((phase + reset_cycles + 1) % ant_period != 0) begin
          @(posedge clk);
          phase++;
        end
        if (reset_open != 0 && u_mem.outstanding() == 0) aligned = 0;
      end
    end
    $display("tb_top: reset asserted at cycle %0d with %0d memory bursts open", cycle,
             u_mem.outstanding());
    rst_n <= 1'b0;
    reset_done = 1;
    repeat (reset_cycles) @(posedge clk);
    if (reset_align != 0) begin
      fork
        begin
          @(posedge clk);
          if (!ant_tvalid[0] || ant_tready[0])
            $fatal(
                1,
                "no sample refused in the cycle after i_rst_n rises (valid %0d, ready %0d)",
                ant_tvalid[0],
                ant_tready[0]
            );
          $display("tb_top: antenna sample offered and refused in the cycle after i_rst_n rises");
        end
      join_none
    end

    // A read, or with +reset_write a write and then a read of the same register, is offered in
    // the cycle after i_rst_n rises, while the block is still in reset. It must be refused then.
    // A read is taken in the next cycle, the first out of reset. A write is taken in the cycle
    // after that, because the host raises its write ready in the cycle after it sees both valids.
    u_host.set_delays(0, 0);
    rst_n <= 1'b1;
    probe_pending = 1;
    fork
      begin
        @(posedge clk);
        if (reset_write_on && !(s_axil_awvalid && s_axil_wvalid))
          $fatal(1, "probe write not offered in the cycle after i_rst_n rises");
        if (!reset_write_on && !s_axil_arvalid)
          $fatal(1, "probe read not offered in the cycle after i_rst_n rises");
        if (s_axil_awready || s_axil_wready || s_axil_arready)
          $fatal(1, "probe taken in the cycle after i_rst_n rises, while the block is in reset");
        @(posedge clk);
        if (!reset_write_on && !(s_axil_arvalid && s_axil_arready))
          $fatal(1, "probe read not taken in the first cycle after reset");
        if (reset_write_on) begin
          if (s_axil_awready || s_axil_wready)
            $fatal(1, "probe write taken in the first cycle after reset, before the host saw it");
          @(posedge clk);
          if (!(s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready))
            $fatal(1, "probe write not taken in the second cycle after reset");
        end
        $display("tb_top: probe refused in the cycle after i_rst_n rises and taken by the port's rules");

        // a probe that sets CTRL.ENABLE opens the antenna inputs within the slack of a clear
        if (reset_write_on && reset_probe == CTRL_ADDRESS && reset_write[0]) begin
          repeat (ENABLE_SLACK + 1) @(posedge clk);
          while (!ant_tvalid[0]) @(posedge clk);
          if (!ant_tready[0])
            $fatal(1, "antenna sample refused at cycle %0d after the probe set CTRL.ENABLE", cycle);
          $display("tb_top: antenna sample taken at cycle %0d after the probe set CTRL.ENABLE", cycle);
        end
      end
      begin
        repeat (PROBE_TIMEOUT) begin
          @(posedge clk);
          if (!probe_pending) break;
        end
        if (probe_pending) $fatal(1, "probe access not answered in %0d cycles", PROBE_TIMEOUT);
      end
    join_none
    if (reset_write_on) begin
      u_host.write32(reset_probe, reset_write, resp);
      if (u_host.last_aborted || resp != RESP_OKAY)
        $fatal(1, "probe write of %h after reset answered %0d", reset_probe, resp);
    end
    u_host.read32(reset_probe, data, resp);
    probe_pending = 0;
    if (u_host.last_aborted || resp != RESP_OKAY)
      $fatal(1, "probe read of %h after reset answered %0d", reset_probe, resp);
    if (reset_check_on && data != reset_probe_data)
      $fatal(
          1,
          "probe read of %h after reset returned %h, expected %h",
          reset_probe,
          data,
          reset_probe_data
      );
    $display("tb_top: probe %s of %h after reset, read back %h",
             reset_write_on ? "write" : "read", reset_probe, data);
    u_host.set_delays(3, 3);

    if (file_exists({outdir, "/after_reset.regs"}))
      u_host.run_script({outdir, "/after_reset.regs"});
  endtask

  task automatic play_antennas();
    antennas_go = 1;
    wait (antenna_finished == '1);
  endtask

  initial begin
    int mismatches;

    // From random initial state the design's registers hold junk until the first clock edge in
    // reset, so RAM enables can carry an address out of range there; its assertions start once
    // the first reset has ended.
    $assertoff(0, u_dut);
    rst_n            = 1'b0;
    cycle            = 0;
    antennas_go      = 0;
    antenna_finished = '0;
    probe_pending    = 0;
    reset_done       = 0;
    foreach (lost_in_operation[a]) begin
      lost_in_operation[a] = 0;
      lost_after_reset[a]  = 0;
    end

    // settings
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "+outdir=<dir> is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("reset_probe=%h", reset_probe)) reset_probe = '0;
    reset_write_on = $value$plusargs("reset_write=%h", reset_write);
    reset_check_on = $value$plusargs("reset_probe_data=%h", reset_probe_data);
    if (reset_write_on && !reset_check_on) begin
      reset_check_on   = 1;
      reset_probe_data = reset_write;
    end
    if (!$value$plusargs("ant_period=%d", ant_period)) ant_period = 4;
    if (!$value$plusargs("ant_jitter=%d", ant_jitter)) ant_jitter = 0;
    if (!$value$plusargs("max_lost=%d", max_lost)) max_lost = 0;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 1000;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 200000;
    if (!$value$plusargs("axi_interleave=%d", axi_interleave)) axi_interleave = 1;
    if (!$value$plusargs("mem_strict=%d", mem_strict)) mem_strict = 1;
    if (!$value$plusargs("mem_ready=%d", mem_ready)) mem_ready = 80;
    if (!$value$plusargs("dropped_pushes=%d", dropped_pushes)) dropped_pushes = 0;
    if (!$value$plusargs("expect_reads=%d", expect_reads)) expect_reads = -1;
    if (!$value$plusargs("early_write_data=%d", early_write_data)) early_write_data = 0;
    if (!$value$plusargs("reset_open=%d", reset_open)) reset_open = 0;
    if (!$value$plusargs("reset_host=%d", reset_host)) reset_host = 0;
    if (!$value$plusargs("reset_align=%d", reset_align)) reset_align = 0;
    if (reset_cycles == 0) $fatal(1, "+reset_cycles must be at least 1");
    u_host.reseed(seed * 8 + 5);
    u_mem.reseed(seed * 8 + 6);
    u_mem.set_interleave(axi_interleave != 0);
    u_mem.set_backpressure(mem_ready, mem_ready, mem_ready);

    // +mem_b_delay holds every write response that many cycles or up to 8 more, so that a
    // stream can reach its limit of open bursts
    if ($value$plusargs("mem_b_delay=%d", mem_b_delay))
      u_mem.set_latency(mem_b_delay, mem_b_delay + 8, 2, 16, 2);
    if (!$value$plusargs("mem_b_hold=%d", mem_b_hold)) mem_b_hold = 0;
    u_watchdog.set_limit(watchdog_limit);

    // memory contents
    if (file_exists({outdir, "/errors.txt"})) u_mem.load_errors({outdir, "/errors.txt"});
    if (file_exists({outdir, "/mem_preload.hex"})) u_mem.load({outdir, "/mem_preload.hex"});

    // expected completions and the buffers each job writes
    if (file_exists({outdir, "/completions.txt"}))
      u_host.load_completions({outdir, "/completions.txt"});
    if (file_exists({outdir, "/buffers.txt"})) u_jobs.load_buffers({outdir, "/buffers.txt"});
    u_jobs.set_dropped_pushes(dropped_pushes);

    repeat (START_RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $asserton(0, u_dut);

    u_host.run_script({outdir, "/setup.regs"});
    // +mem_b_hold gives no write response for that many cycles from the first antenna sample,
    // so that no job of the first frames can end before then
    if (mem_b_hold != 0) u_mem.hold_responses(mem_b_hold);
    fork
      play_antennas();
      u_host.run_script({outdir, "/run.regs"});
      if (reset_at != 0) reset_in_traffic();
    join

    // drain and compare
    repeat (drain_cycles) @(posedge clk);

    // one completion per push
    if (u_jobs.open_jobs() != 0)
      $fatal(1, "%0d pushed jobs have no completion at the end of the run", u_jobs.open_jobs());
    if (u_host.collect_commands != 0 && u_host.missing_completions() != 0)
      $fatal(1, "completions.txt lists jobs that were never collected");
    $display("tb_top: %0d jobs pushed, %0d of them dropped as expected, the others completed",
             u_jobs.push_count(), dropped_pushes);
    if (expect_reads >= 0 && read_bursts != expect_reads)
      $fatal(1, "%0d read bursts issued, %0d expected", read_bursts, expect_reads);
    if (u_mem.outstanding() != 0)
      $fatal(1, "%0d memory bursts still open after the drain", u_mem.outstanding());
    if (file_exists({outdir, "/mem_expect.hex"})) begin
      u_mem.compare({outdir, "/mem_expect.hex"}, '0, MEMORY_TOP, mem_strict != 0, mismatches);
      if (mismatches != 0) $fatal(1, "memory differs from mem_expect.hex in %0d words", mismatches);
    end

    // summary
    for (int a = 0; a < ANTENNAS; a++) begin
      $display("tb_top: antenna %0d offered %0d, lost %0d in reset, %0d before and %0d after", a,
               ant_offered[a], ant_lost[a] - lost_in_operation[a] - lost_after_reset[a],
               lost_in_operation[a], lost_after_reset[a]);
      if (lost_in_operation[a] > max_lost)
        $fatal(
            1,
            "antenna %0d lost %0d samples outside reset, at most %0d allowed",
            a,
            lost_in_operation[a],
            max_lost
        );
    end
    $display("tb_top: interrupts rose %0d completion, %0d error, %0d frame", u_irq.rise_count(
             u_irq.COMPLETION), u_irq.rise_count(u_irq.ERROR), u_irq.rise_count(u_irq.FRAME));
    u_mem.report();
    if (early_write_beats != 0)
      $fatal(
          1,
          "write data offered ahead of its address in %0d cycles, every other check passed",
          early_write_beats
      );
    $display("TEST PASSED");
    $finish;
  end

  // bursts in flight on the memory port
  int unsigned writes_open     [2**AXI_ID_WIDTH];
  int unsigned write_data_owed;
  int unsigned reads_open;

  initial begin
    read_bursts       = 0;
    early_write_beats = 0;
  end

  always @(posedge clk) begin
    int unsigned writes_next[2**AXI_ID_WIDTH];
    int unsigned owed_next;
    int unsigned reads_next;
    writes_next = writes_open;
    owed_next   = write_data_owed;
    reads_next  = reads_open;
    if (!rst_n) begin
      foreach (writes_next[id]) writes_next[id] = 0;
      owed_next  = 0;
      reads_next = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        writes_next[m_axi_awid]++;
        owed_next++;
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) owed_next--;
      if (m_axi_bvalid && m_axi_bready) writes_next[m_axi_bid]--;
      if (m_axi_arvalid && m_axi_arready) begin
        reads_next++;
        read_bursts <= read_bursts + 1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) reads_next--;
    end
    writes_open     <= writes_next;
    write_data_owed <= owed_next;
    reads_open      <= reads_next;
  end

  // memory port rules
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awburst == BURST_INCR && m_axi_awsize == BEAT_SIZE &&
      m_axi_awlen < MAX_BEATS && m_axi_awcache == BURST_CACHE && m_axi_awprot == '0)
  else $fatal(1, "write burst of a shape the memory port never issues");
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arburst == BURST_INCR && m_axi_arsize == BEAT_SIZE &&
      m_axi_arlen < MAX_BEATS && m_axi_arcache == BURST_CACHE && m_axi_arprot == '0)
  else $fatal(1, "read burst of a shape the memory port never issues");
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == '1)
  else $fatal(1, "write beat without every strobe");
  // +early_write_data=1 defers this failure to the end of the run, so that a run can go on to
  // its other checks while this fault is open
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> write_data_owed != 0 || (m_axi_awvalid && m_axi_awready))
  else begin
    if (early_write_data == 0)
      $fatal(
          1,
          "write data ahead of its address (AWVALID %0d, ID %0d at cycle %0d)",
          m_axi_awvalid,
          m_axi_awid,
          cycle
      );
    early_write_beats++;
  end
  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && m_axi_awready |-> writes_open[m_axi_awid] < STREAM_BURSTS)
  else $fatal(1, "more than %0d write bursts open on ID %0d", STREAM_BURSTS, m_axi_awid);
  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready |-> reads_open < STREAM_BURSTS)
  else $fatal(1, "more than %0d read bursts open", STREAM_BURSTS);

  // host port rules
  a_lite_write_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready || s_axil_wready |->
      s_axil_awready && s_axil_wready && s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid)
  else $fatal(1, "write address and data not taken together");
  a_lite_write_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_awready |-> ##[1:2] s_axil_bvalid)
  else $fatal(1, "write response later than two cycles");
  a_lite_read_accept :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> !s_axil_rvalid)
  else $fatal(1, "read address taken while read data waits");
  a_lite_read_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready |-> ##[1:2] s_axil_rvalid)
  else $fatal(1, "read data later than two cycles");

endmodule

bind bnc_top bnc_top_monitor u_monitor (.*);
