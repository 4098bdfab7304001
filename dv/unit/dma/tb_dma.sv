module tb_dma;
  import bnc_pkg::*;

  localparam int CLIENTS = DMA_WRITERS;
  localparam int BURST_MAX = 16;
  localparam int PAGE_BEATS = 256;
  localparam int RANDOM_REQUESTS = 400;
  localparam addr_t READ_REGION = 40'h80_0000_0000 >> 1;

  typedef struct {
    int    tag;
    addr_t addr;
    int    beats;
    user_t user;
    job_t  job;
    bit    in_window;
    bit    error;
  } request_t;

  typedef struct {
    addr_t addr;
    int    beats;
  } burst_t;

  logic clk;
  logic rst_n;

  // dut ports
  user_cfg_t [NUM_USERS-1:0] users;
  logic [CLIENTS-1:0] wr_req_valid;
  logic [CLIENTS-1:0] wr_req_ready;
  dma_req_t [CLIENTS-1:0] wr_req;
  logic [CLIENTS-1:0] wr_data_valid;
  logic [CLIENTS-1:0] wr_data_ready;
  dma_wdata_t [CLIENTS-1:0] wr_data;
  logic rd_req_valid;
  logic rd_req_ready;
  dma_req_t rd_req;
  logic rd_data_valid;
  logic rd_data_ready;
  dma_rdata_t rd_data;
  logic done_valid;
  dma_done_t done;
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // testbench state
  request_t write_pending[CLIENTS][$];
  request_t write_data_queue[CLIENTS][$];
  request_t write_expect[CLIENTS][$];
  burst_t write_bursts[CLIENTS][$];
  request_t read_pending[$];
  request_t read_data_queue[$];
  request_t read_expect[$];
  burst_t read_bursts[$];
  logic [AXI_DATA_W-1:0] image[addr_t];
  logic [AXI_DATA_W-1:0] read_override[addr_t];
  int data_beat[CLIENTS];
  int read_beat;
  int tag_next;
  int done_count;
  int checked_beats;
  bit traffic_on;
  bit in_reset;
  logic [31:0] random_state;
  int seed;
  string outdir;

  bnc_dma u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_users        (users),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req       (wr_req),
      .i_wr_data_valid(wr_data_valid),
      .o_wr_data_ready(wr_data_ready),
      .i_wr_data      (wr_data),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_data_valid(rd_data_valid),
      .i_rd_data_ready(rd_data_ready),
      .o_rd_data      (rd_data),
      .o_done_valid   (done_valid),
      .o_done         (done),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(awready),
      .o_m_axi_awid   (awid),
      .o_m_axi_awaddr (awaddr),
      .o_m_axi_awlen  (awlen),
      .o_m_axi_awsize (awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_awcache(awcache),
      .o_m_axi_awprot (awprot),
      .o_m_axi_wvalid (wvalid),
      .i_m_axi_wready (wready),
      .o_m_axi_wdata  (wdata),
      .o_m_axi_wstrb  (wstrb),
      .o_m_axi_wlast  (wlast),
      .i_m_axi_bvalid (bvalid),
      .o_m_axi_bready (bready),
      .i_m_axi_bid    (bid),
      .i_m_axi_bresp  (bresp),
      .o_m_axi_arvalid(arvalid),
      .i_m_axi_arready(arready),
      .o_m_axi_arid   (arid),
      .o_m_axi_araddr (araddr),
      .o_m_axi_arlen  (arlen),
      .o_m_axi_arsize (arsize),
      .o_m_axi_arburst(arburst),
      .o_m_axi_arcache(arcache),
      .o_m_axi_arprot (arprot),
      .i_m_axi_rvalid (rvalid),
      .o_m_axi_rready (rready),
      .i_m_axi_rid    (rid),
      .i_m_axi_rdata  (rdata),
      .i_m_axi_rresp  (rresp),
      .i_m_axi_rlast  (rlast)
  );

  bnc_axi_mem #(
      .SEED      (11),
      .ADDR_WIDTH(ADDR_W),
      .DATA_WIDTH(AXI_DATA_W),
      .ID_WIDTH  (AXI_ID_W)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arcache(arcache),
      .i_arprot (arprot),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  bnc_watchdog #(
      .LIMIT(20000)
  ) u_watchdog (
      .i_clk (clk),
      .i_kick(done_valid || in_reset)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // The DMA registers its reset once, so it is in reset from the cycle after rst_n falls to the
  // cycle after it rises.
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  // random source
  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int draw(input int low, input int high);
    return low + int'(next_random() % 32'(high - low + 1));
  endfunction

  // reference rules
  function automatic logic [AXI_DATA_W-1:0] beat_value(input int tag, input int beat);
    return {32'(tag), 32'(beat), 32'h5EED_0000 ^ 32'(tag * 131 + beat), 32'(tag) ^ 32'hA5A5_0000};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_pattern(input addr_t addr);
    return {addr[39:8], ~addr[31:0], addr[31:0] ^ 32'h1234_5678, 32'(addr[39:4])};
  endfunction

  function automatic bit window_inside(input addr_t addr, input int beats, input user_t user);
    logic [ADDR_W:0] stop;
    stop = (ADDR_W + 1)'(addr) + (ADDR_W + 1)'(beats * 16);
    return addr >= users[user].window_base && stop <= (ADDR_W + 1)'(users[user].window_limit);
  endfunction

  // error ranges of the memory, one per direction
  localparam addr_t WRITE_ERROR_LO = 40'h00_0004_2000;
  localparam addr_t WRITE_ERROR_HI = 40'h00_0004_20FF;
  localparam addr_t READ_ERROR_LO = READ_REGION + 40'h3000;
  localparam addr_t READ_ERROR_HI = READ_REGION + 40'h303F;

  function automatic bit hits_range(input addr_t addr, input int beats, input addr_t lo,
                                    input addr_t hi);
    for (int beat = 0; beat < beats; beat++) begin
      if (addr + addr_t'(beat * 16) >= lo && addr + addr_t'(beat * 16) <= hi) return 1;
    end
    return 0;
  endfunction

  function automatic void split(input request_t request, ref burst_t bursts[$]);
    addr_t addr;
    int remaining;
    int length;
    addr = request.addr;
    remaining = request.beats;
    while (remaining > 0) begin
      length = remaining < BURST_MAX ? remaining : BURST_MAX;
      if (PAGE_BEATS - int'(addr[11:4]) < length) length = PAGE_BEATS - int'(addr[11:4]);
      bursts.push_back('{addr: addr, beats: length});
      addr += addr_t'(length * 16);
      remaining -= length;
    end
  endfunction

  // stimulus queues
  task automatic queue_write(input int client, input addr_t addr, input int beats,
                             input user_t user, input job_t job);
    request_t request;
    request.tag = tag_next++;
    request.addr = addr;
    request.beats = beats;
    request.user = user;
    request.job = job;
    request.in_window = window_inside(addr, beats, user);
    request.error = request.in_window && hits_range(addr, beats, WRITE_ERROR_LO, WRITE_ERROR_HI);
    write_pending[client].push_back(request);
  endtask

  task automatic queue_read(input addr_t addr, input int beats, input user_t user, input job_t job);
    request_t request;
    request.tag = tag_next++;
    request.addr = addr;
    request.beats = beats;
    request.user = user;
    request.job = job;
    request.in_window = window_inside(addr, beats, user);
    request.error = request.in_window && hits_range(addr, beats, READ_ERROR_LO, READ_ERROR_HI);
    read_pending.push_back(request);
  endtask

  // request and data drivers with random gaps
  for (genvar client = 0; client < CLIENTS; client++) begin : g_writer
    always @(posedge clk) begin
      if (!rst_n || !traffic_on) begin
        wr_req_valid[client]  <= 1'b0;
        wr_data_valid[client] <= 1'b0;
      end else begin
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          request_t request;
          request = write_pending[client].pop_front();
          write_data_queue[client].push_back(request);
          write_expect[client].push_back(request);
          if (request.in_window) split(request, write_bursts[client]);
          wr_req_valid[client] <= 1'b0;
        end else if (!wr_req_valid[client] && write_pending[client].size() != 0 && draw(
                0, 3
            ) == 0) begin
          wr_req_valid[client] <= 1'b1;
          wr_req[client].addr  <= write_pending[client][0].addr;
          wr_req[client].beats <= BEATS_W'(write_pending[client][0].beats);
          wr_req[client].user  <= write_pending[client][0].user;
          wr_req[client].job   <= write_pending[client][0].job;
        end
        if (wr_data_valid[client] && wr_data_ready[client]) begin
          data_beat[client]++;
          if (data_beat[client] == write_data_queue[client][0].beats) begin
            void'(write_data_queue[client].pop_front());
            data_beat[client] = 0;
          end
          wr_data_valid[client] <= 1'b0;
        end
        if ((!wr_data_valid[client] || wr_data_ready[client]) &&
            write_data_queue[client].size() != 0 && draw(
                0, 4
            ) != 0) begin
          wr_data_valid[client] <= 1'b1;
          wr_data[client].data  <= beat_value(write_data_queue[client][0].tag, data_beat[client]);
          wr_data[client].last  <= data_beat[client] == write_data_queue[client][0].beats - 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !traffic_on) begin
      rd_req_valid  <= 1'b0;
      rd_data_ready <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        request_t request;
        request = read_pending.pop_front();
        read_data_queue.push_back(request);
        read_expect.push_back(request);
        if (request.in_window) split(request, read_bursts);
        rd_req_valid <= 1'b0;
      end else if (!rd_req_valid && read_pending.size() != 0 && draw(0, 3) == 0) begin
        rd_req_valid <= 1'b1;
        rd_req.addr  <= read_pending[0].addr;
        rd_req.beats <= BEATS_W'(read_pending[0].beats);
        rd_req.user  <= read_pending[0].user;
        rd_req.job   <= read_pending[0].job;
      end
      rd_data_ready <= draw(0, 3) != 0;
    end
  end

  // read data against the memory contents
  always @(posedge clk) begin
    if (unit_rst_n && rd_data_valid && rd_data_ready) begin
      request_t request;
      addr_t addr;
      logic expect_error;
      logic [AXI_DATA_W-1:0] expect_data;
      if (read_data_queue.size() == 0) $fatal(1, "read data without a request");
      request = read_data_queue[0];
      addr = request.addr + addr_t'(read_beat * 16);
      expect_error = !request.in_window || hits_range(addr, 1, READ_ERROR_LO, READ_ERROR_HI);
      expect_data = expect_error ?
          '0 : (read_override.exists(addr) ? read_override[addr] : read_pattern(addr));
      if (rd_data.error !== expect_error || rd_data.data !== expect_data ||
          rd_data.last !== (read_beat == request.beats - 1)) begin
        $fatal(1, "read beat %0d of request %0d: data %h error %b last %b, expected %h %b",
               read_beat, request.tag, rd_data.data, rd_data.error, rd_data.last, expect_data,
               expect_error);
      end
      checked_beats++;
      read_beat++;
      if (read_beat == request.beats) begin
        void'(read_data_queue.pop_front());
        read_beat = 0;
      end
    end
  end

  // completions in request order per client
  always @(posedge clk) begin
    if (unit_rst_n && done_valid) begin
      request_t request;
      if (done.is_read) begin
        if (read_expect.size() == 0) $fatal(1, "read done without a request");
        request = read_expect.pop_front();
      end else begin
        if (done.client >= 2'(CLIENTS) || write_expect[done.client].size() == 0) begin
          $fatal(1, "write done for client %0d without a request", done.client);
        end
        request = write_expect[done.client].pop_front();
        // overlapping requests come from one stream, so the later one wins
        if (request.in_window) begin
          for (int beat = 0; beat < request.beats; beat++) begin
            addr_t addr;
            addr = request.addr + addr_t'(beat * 16);
            if (!hits_range(addr, 1, WRITE_ERROR_LO, WRITE_ERROR_HI)) begin
              image[addr] = beat_value(request.tag, beat);
            end
          end
        end
      end
      if (done.job !== request.job || done.user !== request.user ||
          done.window !== !request.in_window || done.error !== request.error) begin
        $fatal(1,
               "done of request %0d: job %0d user %0d window %b error %b, expected %0d %0d %b %b",
               request.tag, done.job, done.user, done.window, done.error, request.job,
               request.user, !request.in_window, request.error);
      end
      done_count++;
    end
  end

  // bursts against the split rule, in request order per stream
  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      burst_t expect_burst;
      if (awid >= AXI_ID_W'(CLIENTS) || write_bursts[awid].size() == 0) begin
        $fatal(1, "write burst at %h on id %0d not expected", awaddr, awid);
      end
      expect_burst = write_bursts[awid].pop_front();
      if (awaddr !== expect_burst.addr || int'(awlen) + 1 != expect_burst.beats ||
          awsize !== 3'd4 || awburst !== 2'b01 || awcache !== 4'b0011 || awprot !== '0) begin
        $fatal(1, "write burst %h len %0d, expected %h len %0d", awaddr, awlen + 1,
               expect_burst.addr, expect_burst.beats);
      end
    end
    if (rst_n && arvalid && arready) begin
      burst_t expect_burst;
      if (arid !== '0 || read_bursts.size() == 0)
        $fatal(1, "read burst at %h not expected", araddr);
      expect_burst = read_bursts.pop_front();
      if (araddr !== expect_burst.addr || int'(arlen) + 1 != expect_burst.beats ||
          arsize !== 3'd4 || arburst !== 2'b01) begin
        $fatal(1, "read burst %h len %0d, expected %h len %0d", araddr, arlen + 1,
               expect_burst.addr, expect_burst.beats);
      end
      // a read never overtakes an unanswered write to the same range
      if (u_mem.pending_writes(araddr, araddr + addr_t'((int'(arlen) + 1) * 16 - 1)) != 0) begin
        $fatal(1, "read burst at %h issued while an overlapping write is unanswered", araddr);
      end
    end
    if (rst_n && wvalid && wstrb !== '1) $fatal(1, "write strobes not all set");
  end

  // nothing is offered while in reset, and the AXI4 side is also idle from the first cycle of
  // rst_n low
  always @(posedge clk) begin
    if ((!rst_n || !unit_rst_n) && (awvalid || wvalid || arvalid || bready || rready)) begin
      $fatal(1, "AXI4 handshake active in reset");
    end
    if (!unit_rst_n && (done_valid || wr_req_ready != '0 || wr_data_ready != '0 || rd_req_ready ||
                        rd_data_valid)) begin
      $fatal(1, "dma active in reset");
    end
  end

  task automatic wait_idle(input int limit);
    int cycles;
    cycles = 0;
    while (cycles < limit) begin
      bit busy;
      busy = read_pending.size() != 0 || read_expect.size() != 0;
      for (int client = 0; client < CLIENTS; client++) begin
        busy |= write_pending[client].size() != 0 || write_expect[client].size() != 0;
      end
      if (!busy) return;
      @(posedge clk);
      cycles++;
    end
    $fatal(1, "traffic did not drain in %0d cycles", limit);
  endtask

  task automatic check_memory();
    foreach (image[addr]) begin
      if (u_mem.peek(addr) !== image[addr]) begin
        $fatal(1, "memory at %h holds %h, expected %h", addr, u_mem.peek(addr), image[addr]);
      end
      checked_beats++;
    end
    image.delete();
  endtask

  task automatic clear_model();
    for (int client = 0; client < CLIENTS; client++) begin
      write_pending[client].delete();
      write_data_queue[client].delete();
      write_expect[client].delete();
      write_bursts[client].delete();
      data_beat[client] = 0;
    end
    read_pending.delete();
    read_data_queue.delete();
    read_expect.delete();
    read_bursts.delete();
    image.delete();
    read_beat = 0;
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    in_reset = 1;
    traffic_on = 0;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    clear_model();
    #0.5 rst_n = 1'b1;
    in_reset = 0;
  endtask

  // user windows: user u owns 1 MB at u MB, and user 3 owns the read region
  task automatic set_users();
    for (int user = 0; user < NUM_USERS; user++) begin
      users[user] = '0;
      users[user].enable = 1'b1;
      users[user].window_base = addr_t'(user) << 20;
      users[user].window_limit = (addr_t'(user) + 1) << 20;
      users[user].budget = '1;
    end
    users[3].window_base  = READ_REGION;
    users[3].window_limit = READ_REGION + 40'h10_0000;
    users[5].window_limit = users[5].window_base;
  endtask

  // The memory model is filled from a file written here, in the output folder.
  task automatic preload(input addr_t lo, input addr_t hi);
    int file;
    string path;
    path = {outdir, "/dma_preload.mem"};
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot write %s", path);
    for (addr_t addr = lo; addr < hi; addr += 16) begin
      $fdisplay(file, "%h %h", addr, read_pattern(addr));
    end
    $fclose(file);
    u_mem.load(path);
  endtask

  // disjoint random write regions so that the memory can be checked at the end
  function automatic addr_t write_slot(input int client, input int index, input user_t user);
    return (addr_t'(user) << 20) + addr_t'(client) * 40'h4_0000 + addr_t'(index % 100) * 40'h800 +
        ((index % 5 == 0) ? 40'h0 : addr_t'(16 * (index % 7)));
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 5;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    random_state = 32'(seed) ^ 32'h9E37_79B9;
    tag_next = 1;
    done_count = 0;
    checked_beats = 0;
    users = '0;
    wr_req = '0;
    wr_data = '0;
    rd_req = '0;
    set_users();
    u_mem.set_fatal(1);
    u_mem.add_error_range(WRITE_ERROR_LO, WRITE_ERROR_HI, 1'b0, 1'b1);
    u_mem.add_error_range(READ_ERROR_LO, READ_ERROR_HI, 1'b1, 1'b0);
    preload(READ_REGION, READ_REGION + 40'h8000);
    reset_dut(5);

    // a request in the first cycle after reset
    traffic_on = 1;
    queue_write(0, 40'h0_0010_0000, 1, 4'd1, 5'd3);
    wait_idle(2000);
    check_memory();

    // splits at 16 beats and at 4 KB
    queue_write(0, 40'h0_0010_1000, 16, 4'd1, 5'd1);
    queue_write(1, 40'h0_0010_2000, 17, 4'd1, 5'd2);
    queue_write(2, 40'h0_0010_3FF0, 5, 4'd1, 5'd4);
    queue_write(0, 40'h0_0010_4F80, 300, 4'd1, 5'd6);
    queue_write(1, 40'h0_0011_0000, 511, 4'd1, 5'd7);
    wait_idle(20000);
    check_memory();

    // window violations: past the limit, below the base, and an empty window
    queue_write(0, 40'h0_001F_FFF0, 2, 4'd1, 5'd8);
    queue_write(1, 40'h0_000F_FFF0, 2, 4'd1, 5'd9);
    queue_write(2, 40'h0_0050_0000, 4, 4'd5, 5'd10);
    queue_write(0, 40'h0_0010_8000, 3, 4'd1, 5'd11);
    queue_read(READ_REGION - 40'h10, 2, 4'd3, 5'd12);
    queue_read(READ_REGION + 40'h0FFFF0, 2, 4'd3, 5'd13);
    queue_read(READ_REGION + 40'h100, 20, 4'd3, 5'd14);
    wait_idle(20000);
    check_memory();
    if (u_mem.peek(
            40'h0_0020_0000
        ) !== '0 || u_mem.peek(
            40'h0_000F_FFF0
        ) !== '0 || u_mem.peek(
            40'h0_0050_0000
        ) !== '0) begin
      $fatal(1, "a refused write reached memory");
    end

    // response errors
    queue_write(2, WRITE_ERROR_LO - 40'h20, 4, 4'd0, 5'd15);
    queue_write(0, WRITE_ERROR_HI + 40'h1, 3, 4'd0, 5'd16);
    queue_read(READ_ERROR_LO - 40'h40, 20, 4'd3, 5'd17);
    wait_idle(20000);
    check_memory();

    // a read of a range behind a slow write-back waits for its response
    u_mem.set_latency(200, 300, 2, 16, 2);
    queue_write(2, READ_REGION + 40'h6000, 40, 4'd3, 5'd18);
    for (int beat = 0; beat < 40; beat++) begin
      read_override[READ_REGION+40'h6000+addr_t'(beat*16)] = beat_value(tag_next - 1, beat);
    end
    repeat (60) @(posedge clk);
    queue_read(READ_REGION + 40'h6100, 8, 4'd3, 5'd19);
    wait_idle(20000);
    image.delete();
    read_override.delete();
    preload(READ_REGION + 40'h6000, READ_REGION + 40'h6280);
    u_mem.set_latency(0, 8, 2, 16, 2);

    // seeded random traffic on every stream
    for (int index = 0; index < RANDOM_REQUESTS; index++) begin
      int client;
      user_t user;
      int beats;
      client = draw(0, CLIENTS);
      beats  = (draw(0, 9) == 0) ? draw(17, 120) : draw(1, 40);
      if (client == CLIENTS) begin
        queue_read(READ_REGION + addr_t'(draw(0, 1500) * 16), beats, (draw(0, 9
                   ) == 0) ? 4'd2 : 4'd3, job_t'(draw(0, 31)));
      end else begin
        user = (draw(0, 9) == 0) ? 4'd5 : user_t'(draw(6, 12));
        queue_write(client, write_slot(client, index, user), beats, user, job_t'(draw(0, 31)));
        if (draw(0, 9) == 0) begin
          queue_write(client, (addr_t'(13 + client) << 20) + 40'hFFFF0 - addr_t'(draw(0, 3) * 16),
                      draw(2, 8), user_t'(13 + client), job_t'(draw(0, 31)));
        end
        if (client == DMA_WRITER_HARQ && draw(0, 6) == 0) begin
          queue_write(client, WRITE_ERROR_LO - addr_t'(draw(0, 8) * 16), draw(1, 24), 4'd0,
                      job_t'(draw(0, 31)));
        end
      end
      if (index % 100 == 99) begin
        wait_idle(200000);
        check_memory();
      end
    end
    wait_idle(200000);
    check_memory();

    // reset in mid-traffic, then traffic from the first cycle after it
    for (int index = 0; index < 40; index++) begin
      queue_write(index % CLIENTS, write_slot(index % CLIENTS, index, 4'd7), draw(1, 60), 4'd7,
                  5'd1);
      queue_read(READ_REGION + addr_t'(draw(0, 1500) * 16), draw(1, 60), 4'd3, 5'd2);
    end
    repeat (300) @(posedge clk);
    reset_dut(3);
    traffic_on = 1;
    for (int index = 0; index < 30; index++) begin
      queue_write(index % CLIENTS, write_slot(index % CLIENTS, index + 50, 4'd8), draw(1, 60), 4'd8,
                  5'd2);
      queue_read(READ_REGION + addr_t'(draw(0, 1500) * 16), draw(1, 60), 4'd3, 5'd3);
    end
    wait_idle(200000);
    check_memory();

    if (u_mem.violation_total() != 0) $fatal(1, "memory model saw protocol violations");
    u_mem.report();
    $display("dma: %0d completions, %0d beats checked", done_count, checked_beats);
    $display("TEST PASSED");
    $finish;
  end

endmodule
