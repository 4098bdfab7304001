module tb_bfm;

  localparam int unsigned HALF_PERIOD = 1302;
  localparam int unsigned ADDR_WIDTH = 40;
  localparam int unsigned DATA_WIDTH = 128;
  localparam int unsigned STRB_WIDTH = DATA_WIDTH / 8;
  localparam int unsigned ID_WIDTH = 4;
  localparam int unsigned REG_ADDR_WIDTH = 16;
  localparam int unsigned REGISTER_COUNT = 64;
  localparam logic [REG_ADDR_WIDTH-1:0] TICK_ADDRESS = 16'h00fc;
  localparam logic [REG_ADDR_WIDTH-1:0] REGISTER_LIMIT = 16'h0100;
  localparam int unsigned TICK_CYCLES = 16;
  localparam logic [ADDR_WIDTH-1:0] RANDOM_BASE = 40'ha5_0000_0000;
  localparam int unsigned RANDOM_PAGES = 16;
  localparam logic [ADDR_WIDTH-1:0] BOTH_ERROR_LO = RANDOM_BASE + 40'h4080;
  localparam logic [ADDR_WIDTH-1:0] BOTH_ERROR_HI = RANDOM_BASE + 40'h40bf;
  localparam int unsigned WRITE_BURSTS = 400;
  localparam int unsigned READ_BURSTS = 400;
  localparam int unsigned HOST_OPERATIONS = 300;
  localparam int unsigned ANTENNAS = 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [ADDR_WIDTH-1:0] addr_t;
  typedef logic [DATA_WIDTH-1:0] data_t;
  typedef logic [STRB_WIDTH-1:0] strb_t;
  typedef logic [ADDR_WIDTH-5:0] index_t;

  logic            clk;
  logic            rst_n;
  logic            host_rst_n;
  longint unsigned cycle;
  string           outdir;
  int unsigned     seed;

  // configuration from the generator
  int unsigned     config_jitter;
  int unsigned     config_host_bad;
  int unsigned     config_mem_bad;
  addr_t           preload_base;
  int unsigned     preload_words;
  addr_t           read_error_lo;
  addr_t           read_error_hi;
  addr_t           write_error_lo;
  addr_t           write_error_hi;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // testbench random source
  logic [63:0] random_state;

  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[63:32];
  endfunction

  function automatic data_t random_data();
    return {next_random(), next_random(), next_random(), next_random()};
  endfunction

  // AXI4-Lite between the host and the register slave
  logic                             s_awvalid;
  logic                             s_awready;
  logic  [REG_ADDR_WIDTH-1:0]       s_awaddr;
  logic  [               2:0]       s_awprot;
  logic                             s_wvalid;
  logic                             s_wready;
  logic  [              31:0]       s_wdata;
  logic  [               3:0]       s_wstrb;
  logic                             s_bvalid;
  logic                             s_bready;
  logic  [               1:0]       s_bresp;
  logic                             s_arvalid;
  logic                             s_arready;
  logic  [REG_ADDR_WIDTH-1:0]       s_araddr;
  logic  [               2:0]       s_arprot;
  logic                             s_rvalid;
  logic                             s_rready;
  logic  [              31:0]       s_rdata;
  logic  [               1:0]       s_rresp;

  // AXI4 between the master stimulus and the memory
  logic                             m_awvalid;
  logic                             m_awready;
  logic  [      ID_WIDTH-1:0]       m_awid;
  addr_t                            m_awaddr;
  logic  [               7:0]       m_awlen;
  logic  [               2:0]       m_awsize;
  logic  [               1:0]       m_awburst;
  logic                             m_wvalid;
  logic                             m_wready;
  data_t                            m_wdata;
  strb_t                            m_wstrb;
  logic                             m_wlast;
  logic                             m_bvalid;
  logic                             m_bready;
  logic  [      ID_WIDTH-1:0]       m_bid;
  logic  [               1:0]       m_bresp;
  logic                             m_arvalid;
  logic                             m_arready;
  logic  [      ID_WIDTH-1:0]       m_arid;
  addr_t                            m_araddr;
  logic  [               7:0]       m_arlen;
  logic  [               2:0]       m_arsize;
  logic  [               1:0]       m_arburst;
  logic                             m_rvalid;
  logic                             m_rready;
  logic  [      ID_WIDTH-1:0]       m_rid;
  data_t                            m_rdata;
  logic  [               1:0]       m_rresp;
  logic                             m_rlast;

  // antenna streams
  logic  [      ANTENNAS-1:0]       ant_tvalid;
  logic  [      ANTENNAS-1:0][31:0] ant_tdata;
  logic  [      ANTENNAS-1:0]       ant_tuser;
  logic  [      ANTENNAS-1:0]       ant_tready;
  logic  [      ANTENNAS-1:0]       ant_busy;
  logic  [      ANTENNAS-1:0]       ant_done;
  logic  [      ANTENNAS-1:0][31:0] ant_offered;
  logic  [      ANTENNAS-1:0][31:0] ant_lost;

  logic                             irq_completion;
  logic                             irq_error;
  logic                             irq_frame;
  logic                             progress;

  bnc_axil_host #(
      .SEED      (11),
      .ADDR_WIDTH(REG_ADDR_WIDTH)
  ) u_host (
      .i_clk    (clk),
      .i_rst_n  (host_rst_n),
      .o_awvalid(s_awvalid),
      .i_awready(s_awready),
      .o_awaddr (s_awaddr),
      .o_awprot (s_awprot),
      .o_wvalid (s_wvalid),
      .i_wready (s_wready),
      .o_wdata  (s_wdata),
      .o_wstrb  (s_wstrb),
      .i_bvalid (s_bvalid),
      .o_bready (s_bready),
      .i_bresp  (s_bresp),
      .o_arvalid(s_arvalid),
      .i_arready(s_arready),
      .o_araddr (s_araddr),
      .o_arprot (s_arprot),
      .i_rvalid (s_rvalid),
      .o_rready (s_rready),
      .i_rdata  (s_rdata),
      .i_rresp  (s_rresp)
  );

  bnc_axi_mem #(
      .SEED(23)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(m_awvalid),
      .o_awready(m_awready),
      .i_awid   (m_awid),
      .i_awaddr (m_awaddr),
      .i_awlen  (m_awlen),
      .i_awsize (m_awsize),
      .i_awburst(m_awburst),
      .i_awcache(4'b0011),
      .i_awprot (3'b000),
      .i_wvalid (m_wvalid),
      .o_wready (m_wready),
      .i_wdata  (m_wdata),
      .i_wstrb  (m_wstrb),
      .i_wlast  (m_wlast),
      .o_bvalid (m_bvalid),
      .i_bready (m_bready),
      .o_bid    (m_bid),
      .o_bresp  (m_bresp),
      .i_arvalid(m_arvalid),
      .o_arready(m_arready),
      .i_arid   (m_arid),
      .i_araddr (m_araddr),
      .i_arlen  (m_arlen),
      .i_arsize (m_arsize),
      .i_arburst(m_arburst),
      .i_arcache(4'b0011),
      .i_arprot (3'b000),
      .o_rvalid (m_rvalid),
      .i_rready (m_rready),
      .o_rid    (m_rid),
      .o_rdata  (m_rdata),
      .o_rresp  (m_rresp),
      .o_rlast  (m_rlast)
  );

  bnc_ant_driver #(
      .SEED  (31),
      .JITTER(3)
  ) u_ant_jitter (
      .i_clk          (clk),
      .i_tready       (ant_tready[0]),
      .o_tvalid       (ant_tvalid[0]),
      .o_tdata        (ant_tdata[0]),
      .o_tuser        (ant_tuser[0]),
      .o_busy         (ant_busy[0]),
      .o_done         (ant_done[0]),
      .o_offered_count(ant_offered[0]),
      .o_lost_count   (ant_lost[0])
  );

  bnc_ant_driver #(
      .SEED(37)
  ) u_ant_plain (
      .i_clk          (clk),
      .i_tready       (ant_tready[1]),
      .o_tvalid       (ant_tvalid[1]),
      .o_tdata        (ant_tdata[1]),
      .o_tuser        (ant_tuser[1]),
      .o_busy         (ant_busy[1]),
      .o_done         (ant_done[1]),
      .o_offered_count(ant_offered[1]),
      .o_lost_count   (ant_lost[1])
  );

  bnc_irq_monitor u_irq (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_irq_completion(irq_completion),
      .i_irq_error     (irq_error),
      .i_irq_frame     (irq_frame)
  );

  assign progress = (s_bvalid && s_bready) || (s_rvalid && s_rready) ||
      (m_bvalid && m_bready) || (m_rvalid && m_rready);

  bnc_watchdog #(
      .LIMIT(20000)
  ) u_watchdog (
      .i_clk (clk),
      .i_kick(progress)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // register slave
  logic        [              31:0] slave_registers[REGISTER_COUNT];
  logic        [              31:0] slave_ticks;
  bit                               slave_aw_held;
  bit                               slave_w_held;
  bit                               slave_ar_held;
  bit                               slave_b_busy;
  bit                               slave_r_busy;
  int unsigned                      slave_b_wait;
  int unsigned                      slave_r_wait;
  logic        [REG_ADDR_WIDTH-1:0] slave_aw_addr;
  logic        [REG_ADDR_WIDTH-1:0] slave_ar_addr;
  logic        [              31:0] slave_w_data;
  logic        [               3:0] slave_w_strb;
  int unsigned                      slave_aw_first;
  int unsigned                      slave_w_first;
  bit                               slave_stall;
  bit                               slave_mute;

  always @(posedge clk) begin
    if (!host_rst_n) begin
      foreach (slave_registers[i]) slave_registers[i] = '0;
      slave_ticks   = '0;
      slave_aw_held = 0;
      slave_w_held  = 0;
      slave_ar_held = 0;
      slave_b_busy  = 0;
      slave_r_busy  = 0;
      s_awready <= 1'b0;
      s_wready  <= 1'b0;
      s_arready <= 1'b0;
      s_bvalid  <= 1'b0;
      s_rvalid  <= 1'b0;
    end else begin
      if (cycle % TICK_CYCLES == 0) slave_ticks++;

      // handshakes
      if (s_awvalid && s_awready) begin
        slave_aw_held = 1;
        slave_aw_addr = s_awaddr;
        if (!slave_w_held) slave_aw_first++;
      end
      if (s_wvalid && s_wready) begin
        if (!slave_aw_held) slave_w_first++;
        slave_w_held = 1;
        slave_w_data = s_wdata;
        slave_w_strb = s_wstrb;
      end
      if (s_bvalid && s_bready) slave_b_busy = 0;
      if (s_arvalid && s_arready) begin
        slave_ar_held = 1;
        slave_ar_addr = s_araddr;
      end
      if (s_rvalid && s_rready) slave_r_busy = 0;

      // write
      if (slave_aw_held && slave_w_held && !slave_b_busy) begin
        if (slave_aw_addr < REGISTER_LIMIT) begin
          if (slave_aw_addr != TICK_ADDRESS)
            for (int lane = 0; lane < 4; lane++)
            if (slave_w_strb[lane])
              slave_registers[slave_aw_addr[7:2]][lane*8+:8] = slave_w_data[lane*8+:8];
          s_bresp <= RESP_OKAY;
        end else begin
          s_bresp <= RESP_SLVERR;
        end
        slave_aw_held = 0;
        slave_w_held  = 0;
        slave_b_busy  = 1;
        slave_b_wait  = next_random() % 4;
      end else if (slave_b_busy && slave_b_wait > 0) begin
        slave_b_wait--;
      end

      // read
      if (slave_ar_held && !slave_r_busy) begin
        if (slave_ar_addr >= REGISTER_LIMIT) begin
          s_rdata <= 32'hdead_beef;
          s_rresp <= RESP_SLVERR;
        end else begin
          if (slave_ar_addr == TICK_ADDRESS) s_rdata <= slave_ticks;
          else s_rdata <= slave_registers[slave_ar_addr[7:2]];
          s_rresp <= RESP_OKAY;
        end
        slave_ar_held = 0;
        slave_r_busy  = 1;
        slave_r_wait  = next_random() % 4;
      end else if (slave_r_busy && slave_r_wait > 0) begin
        slave_r_wait--;
      end

      s_bvalid  <= slave_b_busy && slave_b_wait == 0 && !slave_mute;
      s_rvalid  <= slave_r_busy && slave_r_wait == 0 && !slave_mute;
      s_awready <= !slave_aw_held && !slave_stall && next_random() % 100 < 60;
      s_wready  <= !slave_w_held && !slave_stall && next_random() % 100 < 60;
      s_arready <= !slave_ar_held && !slave_stall && next_random() % 100 < 60;
    end
  end

  // AXI4 master stimulus
  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    addr_t               addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [31:0]         tag;
    logic [8:0]          beat;
    logic [63:0]         aw_cycle;
  } request_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } write_beat_t;

  request_t               write_requests   [      $];
  write_beat_t            write_beats      [      $];
  request_t               read_requests    [      $];
  request_t               writes_open      [      $];
  request_t               reads_open       [      $];
  request_t               writes_issued    [      $];
  data_t                  beat_data        [logic     [39:0]];
  strb_t                  beat_strb        [logic     [39:0]];
  longint unsigned        write_done_cycle [logic     [31:0]];
  data_t                  model            [index_t];
  logic            [31:0] next_tag;
  bit                     raw_address;
  bit                     hold_responses;
  int unsigned            b_reordered;
  int unsigned            r_interleaved;
  int unsigned            r_checked;
  int unsigned            b_checked;
  int unsigned            b_errors;
  int unsigned            r_errors;
  int unsigned            peak_writes_open;
  int unsigned            peak_reads_open;
  logic            [31:0] r_previous_tag;
  bit                     r_previous_done;

  function automatic addr_t address_of_beat(input addr_t start, input logic [2:0] size,
                                            input int unsigned beat);
    addr_t bytes;
    bytes = addr_t'(1) << size;
    return beat == 0 ? start : (start & ~(bytes - 1)) + addr_t'(beat) * bytes;
  endfunction

  function automatic bit overlaps(input addr_t address, input addr_t lo, input addr_t hi);
    addr_t first;
    first = {address[ADDR_WIDTH-1:4], 4'h0};
    return first <= hi && first + 15 >= lo;
  endfunction

  function automatic bit read_error(input addr_t address);
    return overlaps(address, read_error_lo, read_error_hi) ||
        overlaps(address, BOTH_ERROR_LO, BOTH_ERROR_HI);
  endfunction

  function automatic bit write_error(input addr_t address);
    return overlaps(address, write_error_lo, write_error_hi) ||
        overlaps(address, BOTH_ERROR_LO, BOTH_ERROR_HI);
  endfunction

  function automatic data_t model_word(input addr_t address);
    return model.exists(address[ADDR_WIDTH-1:4]) ? model[address[ADDR_WIDTH-1:4]] : '0;
  endfunction

  function automatic data_t preload_word(input addr_t address);
    logic [31:0] low;
    low = address[31:0];
    return {low ^ 32'h3c3c_3c3c, address[39:8], 32'h0123_4567 + low, ~low};
  endfunction

  // Byte lanes of one beat. An unaligned start leaves out the bytes below the address.
  function automatic strb_t lane_mask(input addr_t address, input logic [2:0] size);
    logic  [4:0] count;
    logic  [3:0] low;
    strb_t       lanes;
    count = 5'(1) << size;
    low   = address[3:0] & ~4'(count - 1);
    lanes = strb_t'((32'(1) << count) - 1) << low;
    return lanes & ~strb_t'((32'(1) << address[3:0]) - 1);
  endfunction

  task automatic queue_write(input logic [ID_WIDTH-1:0] id, input addr_t addr,
                             input logic [7:0] len, input logic [2:0] size, input bit bad_last);
    request_t    request;
    write_beat_t beat;
    addr_t       address;
    request      = '0;
    request.id   = id;
    request.addr = addr;
    request.len  = len;
    request.size = size;
    request.tag  = next_tag++;
    for (int unsigned n = 0; n <= len; n++) begin
      address   = address_of_beat(addr, size, n);
      beat.data = random_data();
      beat.strb = next_random() % 4 == 0 ? strb_t'(random_data()) : '1;
      beat.strb &= lane_mask(address, size);
      beat.last = bad_last ? n == 1 : n == len;
      beat_data[{request.tag, n[7:0]}] = beat.data;
      beat_strb[{request.tag, n[7:0]}] = beat.strb;
      write_beats.push_back(beat);
    end
    write_requests.push_back(request);
  endtask

  task automatic queue_read(input logic [ID_WIDTH-1:0] id, input addr_t addr, input logic [7:0] len,
                            input logic [2:0] size);
    request_t request;
    request      = '0;
    request.id   = id;
    request.addr = addr;
    request.len  = len;
    request.size = size;
    request.tag  = next_tag++;
    read_requests.push_back(request);
  endtask

  task automatic wait_master_idle();
    while (write_requests.size() != 0 || write_beats.size() != 0 || read_requests.size() != 0 ||
           writes_open.size() != 0 || reads_open.size() != 0)
      @(posedge clk);

    // the memory takes the same edge in its own process
    @(posedge clk);
  endtask

  function automatic void check_write_response();
    int       position;
    request_t request;
    bit       error;
    addr_t    address;
    data_t    word;
    position = -1;
    foreach (writes_open[i]) begin
      if (writes_open[i].id == m_bid) begin
        position = i;
        break;
      end
    end
    if (position < 0) $fatal(1, "write response with idle ID %0d", m_bid);
    if (position != 0) b_reordered++;
    request = writes_open[position];
    writes_open.delete(position);

    // commit the burst to the model
    error = 0;
    for (int unsigned n = 0; n <= request.len; n++) begin
      address = address_of_beat(request.addr, request.size, n);
      if (write_error(address)) begin
        error = 1;
        continue;
      end
      word = model_word(address);
      for (int lane = 0; lane < STRB_WIDTH; lane++)
      if (beat_strb[{request.tag, n[7:0]}][lane])
        word[lane*8+:8] = beat_data[{request.tag, n[7:0]}][lane*8+:8];
      model[address[ADDR_WIDTH-1:4]] = word;
    end
    if (m_bresp != (error ? RESP_SLVERR : RESP_OKAY))
      $fatal(1, "write %0d at %h answered %0d", request.tag, request.addr, m_bresp);
    if (error) b_errors++;
    write_done_cycle[request.tag] = cycle + 1;
    b_checked++;
  endfunction

  function automatic void check_read_beat();
    int       position;
    request_t request;
    addr_t    address;
    strb_t    lanes;
    data_t    expected;
    position = -1;
    foreach (reads_open[i]) begin
      if (reads_open[i].id == m_rid) begin
        position = i;
        break;
      end
    end
    if (position < 0) $fatal(1, "read data with idle ID %0d", m_rid);
    request = reads_open[position];
    if (!r_previous_done && r_previous_tag != request.tag) r_interleaved++;

    address = address_of_beat(request.addr, request.size, request.beat);
    if (read_error(address)) begin
      if (m_rresp != RESP_SLVERR) $fatal(1, "read of %h answered %0d", address, m_rresp);
      r_errors++;
    end else begin
      if (m_rresp != RESP_OKAY) $fatal(1, "read of %h answered %0d", address, m_rresp);
      lanes    = lane_mask(address, request.size);
      expected = model_word(address);
      for (int lane = 0; lane < STRB_WIDTH; lane++)
      if (lanes[lane] && m_rdata[lane*8+:8] != expected[lane*8+:8])
        $fatal(
            1, "read of %h returned %h, expected %h (lanes %h)", address, m_rdata, expected, lanes
        );
    end
    if (m_rlast != (request.beat == request.len))
      $fatal(1, "RLAST %0d on beat %0d of a %0d-beat read", m_rlast, request.beat, request.len + 1);
    r_checked++;

    request.beat++;
    r_previous_tag  = request.tag;
    r_previous_done = request.beat > request.len;
    if (r_previous_done) reads_open.delete(position);
    else reads_open[position] = request;
  endfunction

  always @(posedge clk) begin
    request_t request;
    if (!rst_n) begin
      write_requests.delete();
      write_beats.delete();
      read_requests.delete();
      writes_open.delete();
      reads_open.delete();
      r_previous_done = 1;
      m_awvalid <= 1'b0;
      m_wvalid  <= 1'b0;
      m_arvalid <= 1'b0;
      m_bready  <= 1'b0;
      m_rready  <= 1'b0;
    end else begin
      // handshakes
      if (m_awvalid && m_awready && !raw_address) begin
        request = write_requests[0];
        write_requests.delete(0);
        request.aw_cycle = cycle + 1;
        writes_open.push_back(request);
        writes_issued.push_back(request);
      end
      if (m_wvalid && m_wready) write_beats.delete(0);
      if (m_bvalid && m_bready) check_write_response();
      if (m_arvalid && m_arready && !raw_address) begin
        request = read_requests[0];
        read_requests.delete(0);
        reads_open.push_back(request);
      end
      if (m_rvalid && m_rready) check_read_beat();
      if (writes_open.size() > peak_writes_open) peak_writes_open = writes_open.size();
      if (reads_open.size() > peak_reads_open) peak_reads_open = reads_open.size();

      // next cycle
      if (!raw_address) begin
        if ((m_awvalid && !m_awready) || (write_requests.size() != 0 && next_random() % 100 < 60))
        begin
          m_awvalid <= 1'b1;
          m_awid    <= write_requests[0].id;
          m_awaddr  <= write_requests[0].addr;
          m_awlen   <= write_requests[0].len;
          m_awsize  <= write_requests[0].size;
          m_awburst <= BURST_INCR;
        end else begin
          m_awvalid <= 1'b0;
        end
        if ((m_arvalid && !m_arready) || (read_requests.size() != 0 && next_random() % 100 < 60))
        begin
          m_arvalid <= 1'b1;
          m_arid    <= read_requests[0].id;
          m_araddr  <= read_requests[0].addr;
          m_arlen   <= read_requests[0].len;
          m_arsize  <= read_requests[0].size;
          m_arburst <= BURST_INCR;
        end else begin
          m_arvalid <= 1'b0;
        end
      end
      if ((m_wvalid && !m_wready) || (write_beats.size() != 0 && next_random() % 100 < 70)) begin
        m_wvalid <= 1'b1;
        m_wdata  <= write_beats[0].data;
        m_wstrb  <= write_beats[0].strb;
        m_wlast  <= write_beats[0].last;
      end else begin
        m_wvalid <= 1'b0;
      end
      m_bready <= !hold_responses && next_random() % 100 < 70;
      m_rready <= !hold_responses && next_random() % 100 < 70;
    end
  end

  // Random INCR burst inside one 4 KB page. A fifth of them start in the first 256 bytes
  // of the pages that hold error ranges.
  task automatic random_burst(input bit in_preload, output addr_t addr, output logic [7:0] len,
                              output logic [2:0] size);
    int unsigned bytes;
    int unsigned span;
    int unsigned offset;
    addr_t       page;
    size  = next_random() % 5 == 0 ? 3'd2 : 3'd4;
    bytes = 1 << size;
    len   = next_random() % 10 == 0 ? 8'(next_random() % 64) : 8'(next_random() % 16);
    if (in_preload) begin
      page = preload_base;
      span = preload_words * 16;
    end else begin
      page = RANDOM_BASE + addr_t'(next_random() % RANDOM_PAGES) * 4096;
      span = 4096;
      if (next_random() % 5 == 0) begin
        page = RANDOM_BASE + addr_t'(2 + next_random() % 3) * 4096;
        span = 256 + (len + 1) * bytes;
      end
    end
    if ((len + 1) * bytes > span) len = 8'(span / bytes - 1);
    offset = (next_random() % ((span - (len + 1) * bytes) / bytes + 1)) * bytes;
    if (next_random() % 5 == 0) offset += next_random() % bytes;
    addr = page + offset;
  endtask

  // memory checks
  task automatic memory_checks();
    addr_t                 addr;
    logic            [7:0] len;
    logic            [2:0] size;
    int                    mismatches;
    logic            [3:0] id;
    addr_t                 logged_addr;
    logic            [7:0] logged_len;
    logic            [1:0] logged_resp;
    longint unsigned       logged_aw;
    longint unsigned       logged_b;
    bit                    logged_done;
    longint                latest;
    longint                logged_latest;
    int                    file;
    int                    lines;
    string                 line;

    // writes, then reads of everything
    for (int i = 0; i < WRITE_BURSTS; i++) begin
      random_burst(0, addr, len, size);
      queue_write(4'(next_random() % 8), addr, len, size, 0);
      if (next_random() % 4 == 0) @(posedge clk);
    end
    wait_master_idle();
    for (int i = 0; i < READ_BURSTS; i++) begin
      random_burst(next_random() % 6 == 0, addr, len, size);
      queue_read(4'(next_random() % 8), addr, len, size);
      if (next_random() % 4 == 0) @(posedge clk);
    end
    wait_master_idle();
    if (u_mem.outstanding() != 0) $fatal(1, "memory still holds %0d bursts", u_mem.outstanding());

    // the randomization must have produced the cases it is there for
    if (b_reordered == 0) $fatal(1, "no write response came out of order");
    if (r_interleaved == 0) $fatal(1, "no read data was interleaved");
    if (peak_writes_open < 2 || peak_reads_open < 2) $fatal(1, "never more than one outstanding");
    if (b_errors == 0 || r_errors == 0) $fatal(1, "no SLVERR was seen");
    $display("memory: %0d writes, %0d SLVERR, %0d out of order", b_checked, b_errors, b_reordered);
    $display("memory: %0d read beats, %0d SLVERR, %0d interleaved", r_checked, r_errors,
             r_interleaved);

    // write log against the issue order
    if (u_mem.write_count() != writes_issued.size())
      $fatal(1, "memory logged %0d writes, %0d issued", u_mem.write_count(), writes_issued.size());
    foreach (writes_issued[i]) begin
      u_mem.get_write(i, id, logged_addr, logged_len, logged_resp, logged_aw, logged_b,
                      logged_done);
      if (id != writes_issued[i].id || logged_addr != writes_issued[i].addr ||
          logged_len != writes_issued[i].len || !logged_done ||
          logged_aw != writes_issued[i].aw_cycle ||
          logged_b != write_done_cycle[writes_issued[i].tag])
        $fatal(1, "write log entry %0d differs from the issued write", i);
    end
    for (int page = 0; page < RANDOM_PAGES; page++) begin
      latest = -1;
      foreach (writes_issued[i]) begin
        addr_t first;
        addr_t last;
        first = writes_issued[i].addr;
        last = address_of_beat(first, writes_issued[i].size, writes_issued[i].len) +
            (addr_t'(1) << writes_issued[i].size) - 1;
        if (first <= RANDOM_BASE + page * 4096 + 4095 && last >= RANDOM_BASE + page * 4096 &&
            longint'(write_done_cycle[writes_issued[i].tag]) > latest)
          latest = longint'(write_done_cycle[writes_issued[i].tag]);
      end
      logged_latest =
          u_mem.last_write_response(RANDOM_BASE + page * 4096, RANDOM_BASE + page * 4096 + 4095);
      if (logged_latest != latest) $fatal(1, "last write response of page %0d wrong", page);
    end
    if (u_mem.pending_writes(RANDOM_BASE, RANDOM_BASE + RANDOM_PAGES * 4096) != 0)
      $fatal(1, "writes still pending");

    // expected files against the preloaded words
    u_mem.compare({outdir, "/expect_good.hex"}, preload_base, preload_base + preload_words * 16 - 1,
                  1, mismatches);
    if (mismatches != 0) $fatal(1, "good expected file gave %0d mismatches", mismatches);
    u_mem.compare({outdir, "/expect_bad.hex"}, preload_base, preload_base + preload_words * 16 - 1,
                  1, mismatches);
    if (mismatches != config_mem_bad)
      $fatal(1, "bad expected file gave %0d mismatches, planted %0d", mismatches, config_mem_bad);

    // a bus write to a hole is caught only in strict mode
    queue_write(4'h1, preload_base + 16 * 3, 0, 4, 0);
    wait_master_idle();
    u_mem.compare({outdir, "/expect_good.hex"}, preload_base, preload_base + preload_words * 16 - 1,
                  1, mismatches);
    if (mismatches != 1) $fatal(1, "strict compare gave %0d mismatches, expected 1", mismatches);
    u_mem.compare({outdir, "/expect_good.hex"}, preload_base, preload_base + preload_words * 16 - 1,
                  0, mismatches);
    if (mismatches != 0) $fatal(1, "loose compare gave %0d mismatches", mismatches);

    // dump round trip
    u_mem.dump({outdir, "/dump.hex"}, preload_base, preload_base + preload_words * 16 - 1);
    u_mem.compare({outdir, "/dump.hex"}, preload_base, preload_base + preload_words * 16 - 1, 1,
                  mismatches);
    if (mismatches != 0) $fatal(1, "dump compare gave %0d mismatches", mismatches);
    file  = $fopen({outdir, "/dump.hex"}, "r");
    lines = 0;
    while ($fgets(line, file) != 0) lines++;
    $fclose(file);
    if (lines != preload_words - (preload_words + 3) / 7 + 1)
      $fatal(1, "dump holds %0d words", lines);

    protocol_violations();
  endtask

  // A reset with bursts in flight drops them without a response, and a burst without a
  // response leaves the memory unchanged.
  task automatic memory_reset();
    addr_t                 addr;
    logic            [7:0] len;
    logic            [2:0] size;
    logic            [3:0] id;
    logic            [1:0] resp;
    longint unsigned       aw_cycle;
    longint unsigned       b_cycle;
    bit                    completed;
    int unsigned           dropped;

    for (int i = 0; i < 40; i++) begin
      random_burst(0, addr, len, size);
      if (i % 2 == 0) queue_write(4'(next_random() % 8), addr, len, size, 0);
      else queue_read(4'(next_random() % 8), addr, len, size);
    end
    hold_responses = 1;
    repeat (60) @(posedge clk);
    if (!m_bvalid || !m_rvalid) $fatal(1, "no response waiting at the reset");
    rst_n <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (m_awready || m_wready || m_arready || m_bvalid || m_rvalid)
        $fatal(1, "memory handshakes in reset");
    end
    if (u_mem.outstanding() != 0) $fatal(1, "memory kept bursts through reset");
    dropped = 0;
    for (int i = 0; i < u_mem.write_count(); i++) begin
      u_mem.get_write(i, id, addr, len, resp, aw_cycle, b_cycle, completed);
      if (!completed) dropped++;
    end
    if (dropped == 0) $fatal(1, "no write was dropped by the reset");
    rst_n <= 1'b1;
    hold_responses = 0;
    @(posedge clk);

    // every word the writes could have touched reads as the model says
    for (int page = 0; page < RANDOM_PAGES; page++)
      for (int part = 0; part < 16; part++)
        queue_read(4'(part % 8), RANDOM_BASE + page * 4096 + part * 256, 15, 4);
    wait_master_idle();
    $display("memory reset dropped %0d writes", dropped);
  endtask

  // Each rule of the checker is broken once on purpose, with the checker set to count.
  task automatic protocol_violations();
    string names [$];
    string broken[$];
    int    expected;
    int    counted;
    if (u_mem.violation_total() != 0) $fatal(1, "violations before injection");
    u_mem.set_fatal(0);

    queue_write(4'h2, RANDOM_BASE + 40'h5000, 3, 4, 1);
    queue_write(4'h3, RANDOM_BASE + 40'h5ff0, 1, 4, 0);
    queue_write(4'h4, RANDOM_BASE + 40'h7fe0, 3, 4, 0);
    queue_read(4'h3, RANDOM_BASE + 40'h6ff0, 2, 4);
    wait_master_idle();

    u_mem.set_backpressure(0, 70, 0);
    repeat (2) @(posedge clk);
    raw_address = 1;
    m_awaddr  <= RANDOM_BASE;
    m_awlen   <= '0;
    m_awsize  <= 3'd4;
    m_awburst <= BURST_INCR;
    m_awvalid <= 1'b1;
    m_araddr  <= RANDOM_BASE;
    m_arlen   <= '0;
    m_arsize  <= 3'd4;
    m_arburst <= BURST_INCR;
    m_arvalid <= 1'b1;
    repeat (2) @(posedge clk);
    m_awvalid <= 1'b0;
    m_araddr  <= RANDOM_BASE + 40'h10;
    @(posedge clk);
    m_arvalid <= 1'b0;
    repeat (2) @(posedge clk);
    raw_address = 0;
    u_mem.set_backpressure(70, 70, 70);
    u_mem.set_fatal(1);

    names = '{
        "aw_hold",
        "aw_stable",
        "w_hold",
        "w_stable",
        "ar_hold",
        "ar_stable",
        "b_hold",
        "r_hold",
        "aw_burst",
        "ar_burst",
        "aw_page",
        "ar_page",
        "wlast_early",
        "wlast_missing"
    };
    broken = '{
        "aw_hold",
        "ar_hold",
        "ar_stable",
        "aw_page",
        "ar_page",
        "wlast_early",
        "wlast_missing"
    };
    foreach (names[i]) begin
      expected = 0;
      foreach (broken[j]) if (broken[j] == names[i]) expected = names[i] == "aw_page" ? 2 : 1;
      counted = u_mem.violations(names[i]);
      if (counted != expected)
        $fatal(1, "checker counted %0d %s violations, expected %0d", counted, names[i], expected);
    end
    if (u_mem.violation_total() != 8) $fatal(1, "checker counted unexpected violations");
  endtask

  // host checks
  task automatic host_checks();
    int                     mismatches;
    logic            [31:0] expected   [REGISTER_COUNT-1];
    logic            [31:0] data;
    logic            [ 1:0] resp;
    logic            [15:0] address;
    longint unsigned        start;

    u_host.run_script({outdir, "/host_good.regs"});
    u_host.check_script({outdir, "/host_bad.regs"}, mismatches);
    if (mismatches != config_host_bad)
      $fatal(1, "bad script gave %0d mismatches, planted %0d", mismatches, config_host_bad);

    // random accesses against a scoreboard
    foreach (expected[i]) begin
      expected[i] = next_random();
      u_host.write32(16'(i * 4), expected[i], resp);
      if (resp != RESP_OKAY) $fatal(1, "write response %0d", resp);
    end
    for (int i = 0; i < HOST_OPERATIONS; i++) begin
      if (next_random() % 10 == 0) address = 16'h0100 + 16'(next_random() % 64) * 4;
      else address = 16'(next_random() % (REGISTER_COUNT - 1)) * 4;
      if (next_random() % 2 == 0) begin
        data = next_random();
        u_host.write32(address, data, resp);
        if (address < REGISTER_LIMIT) expected[address[7:2]] = data;
      end else begin
        u_host.read32(address, data, resp);
        if (address < REGISTER_LIMIT && data != expected[address[7:2]])
          $fatal(1, "register %h read %h, expected %h", address, data, expected[address[7:2]]);
      end
      if (resp != (address < REGISTER_LIMIT ? RESP_OKAY : RESP_SLVERR))
        $fatal(1, "access to %h answered %0d", address, resp);
    end
    if (slave_aw_first == 0 || slave_w_first == 0)
      $fatal(1, "AW and W never arrived in both orders");

    // poll waits for a later change
    fork
      begin
        repeat (300) @(posedge clk);
        slave_registers[16] = 32'h1234_5678;
      end
    join_none
    start = cycle;
    u_host.poll32(16'h0040, 32'hffff_ffff, 32'h1234_5678, 2000);
    if (cycle - start < 300) $fatal(1, "poll returned before the register changed");

    host_reset();
  endtask

  // A reset cuts a waiting write inside a script and a read waiting on either phase, drops
  // the bus at once, and an access in the first cycle after it is answered.
  task automatic host_reset();
    int          mismatches;
    logic [31:0] data;
    logic [ 1:0] resp;

    slave_stall = 1;
    fork
      u_host.check_script({outdir, "/host_good.regs"}, mismatches);
    join_none
    repeat (10) @(posedge clk);
    if (!s_awvalid || !s_wvalid) $fatal(1, "host is not waiting on the stalled write");
    pulse_host_reset();
    wait fork;
    if (!u_host.last_script_cut || mismatches != 0) $fatal(1, "script not cut by the reset");
    slave_stall = 0;
    host_rst_n <= 1'b1;
    @(posedge clk);

    for (int phase = 0; phase < 2; phase++) begin
      slave_stall = phase == 0;
      slave_mute  = phase == 1;
      fork
        u_host.read32(16'h0008, data, resp);
      join_none
      repeat (10) @(posedge clk);
      if (phase == 0 ? !s_arvalid : !s_rready) $fatal(1, "host is not waiting on the read");
      pulse_host_reset();
      wait fork;
      if (!u_host.last_aborted) $fatal(1, "read not cut by the reset");
      slave_stall = 0;
      slave_mute  = 0;
      if (phase == 0) begin
        host_rst_n <= 1'b1;
        @(posedge clk);
      end
    end

    u_host.set_delays(0, 0);
    host_rst_n <= 1'b1;
    fork
      begin
        @(posedge clk);
        if (!s_arvalid) $fatal(1, "no read in the first cycle after reset");
      end
    join_none
    u_host.read32(16'h0008, data, resp);
    if (u_host.last_aborted || resp != RESP_OKAY || data != '0)
      $fatal(1, "first read after reset gave %h resp %0d", data, resp);
    u_host.set_delays(3, 3);
  endtask

  // Leaves reset asserted. The host must let go of the bus from the first reset cycle.
  task automatic pulse_host_reset();
    host_rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (s_awvalid || s_wvalid || s_arvalid || s_bready || s_rready)
        $fatal(1, "host drives the bus in reset");
    end
  endtask

  // antenna checks
  typedef struct packed {
    logic [31:0] slot;
    logic [7:0]  window;
    logic [31:0] data;
    logic        user;
  } sample_t;

  sample_t         expected_samples[ANTENNAS] [$];
  longint unsigned stream_end      [ANTENNAS];
  longint unsigned stream_base     [ANTENNAS];
  bit              stream_started  [ANTENNAS];
  bit              stream_finished [ANTENNAS];
  int unsigned     stream_lost     [ANTENNAS];
  int unsigned     stream_jittered [ANTENNAS];
  int unsigned     stream_samples  [ANTENNAS];

  task automatic load_expected(input int antenna, input string path);
    int                 file;
    string              line;
    string              kind;
    int unsigned        slot;
    int unsigned        window;
    logic        [31:0] data;
    int unsigned        user;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      if ($fgets(line, file) == 0) break;
      if (line.substr(0, 0) == "E") begin
        void'($sscanf(line, "%s %d", kind, slot));
        stream_end[antenna] = slot;
      end else begin
        if ($sscanf(line, "%d %d %h %d", slot, window, data, user) != 4)
          $fatal(1, "bad expect line '%s'", line);
        expected_samples[antenna].push_back('{slot, 8'(window), data, user[0]});
      end
    end
    $fclose(file);
    stream_samples[antenna] = expected_samples[antenna].size();
  endtask

  always @(posedge clk) begin
    ant_tready[0] <= next_random() % 4 != 0;
    ant_tready[1] <= (cycle / 5) % 4 != 0;
  end

  always @(posedge clk) begin
    sample_t sample;
    longint  offset;
    for (int a = 0; a < ANTENNAS; a++) begin
      if (ant_busy[a] && !stream_started[a]) begin
        stream_started[a] = 1;
        stream_base[a]    = cycle;
      end
      if (ant_tvalid[a]) begin
        if (!stream_started[a] || expected_samples[a].size() == 0)
          $fatal(1, "antenna %0d offered an extra sample", a);
        sample = expected_samples[a][0];
        expected_samples[a].delete(0);
        offset = longint'(cycle - stream_base[a]) - longint'(sample.slot);
        if (ant_tdata[a] != sample.data || ant_tuser[a] != sample.user)
          $fatal(
              1,
              "antenna %0d offered %h user %0d, expected %h user %0d",
              a,
              ant_tdata[a],
              ant_tuser[a],
              sample.data,
              sample.user
          );
        if (offset < 0 || offset > longint'(sample.window))
          $fatal(
              1, "antenna %0d sample for slot %0d offered %0d cycles off", a, sample.slot, offset
          );
        if (offset != 0) stream_jittered[a]++;
        if (!ant_tready[a]) stream_lost[a]++;
      end
      if (ant_done[a] && stream_started[a] && !stream_finished[a]) begin
        stream_finished[a] = 1;
        if (cycle - stream_base[a] != stream_end[a])
          $fatal(
              1,
              "antenna %0d finished after %0d cycles, expected %0d",
              a,
              cycle - stream_base[a],
              stream_end[a]
          );
      end
    end
  end

  task automatic antenna_checks();
    load_expected(0, {outdir, "/ant_jitter.expect"});
    load_expected(1, {outdir, "/ant_plain.expect"});
    u_ant_jitter.set_timing(4, config_jitter);
    u_ant_jitter.start({outdir, "/ant_jitter.hex"});
    u_ant_plain.start({outdir, "/ant_plain.hex"});
    u_ant_jitter.wait_done();
    u_ant_plain.wait_done();
    repeat (2) @(posedge clk);
    for (int a = 0; a < ANTENNAS; a++) begin
      if (!stream_finished[a] || expected_samples[a].size() != 0)
        $fatal(1, "antenna %0d left %0d samples", a, expected_samples[a].size());
      if (ant_offered[a] != stream_samples[a] || ant_lost[a] != stream_lost[a])
        $fatal(
            1,
            "antenna %0d counted %0d offered and %0d lost, testbench saw %0d and %0d",
            a,
            ant_offered[a],
            ant_lost[a],
            stream_samples[a],
            stream_lost[a]
        );
      if (stream_lost[a] == 0) $fatal(1, "antenna %0d never lost a sample", a);
      $display("antenna %0d: %0d samples, %0d lost, %0d jittered", a, stream_samples[a],
               stream_lost[a], stream_jittered[a]);
    end
    if (stream_jittered[0] == 0 || stream_jittered[1] != 0) $fatal(1, "jitter not as configured");
  endtask

  // interrupt checks
  task automatic irq_checks();
    bit              seen;
    int unsigned     completions;
    int unsigned     errors;
    int unsigned     frames;
    longint unsigned now;
    bit              frame_now;
    bit              frame_before;
    bit              error_before;
    irq_completion = 1'b0;
    irq_error      = 1'b0;
    irq_frame      = 1'b0;
    repeat (20) @(posedge clk);
    for (int i = 0; i < 5; i++) begin
      irq_completion <= 1'b1;
      @(posedge clk);
      irq_completion <= 1'b0;
      repeat (3) @(posedge clk);
    end
    irq_error <= 1'b1;
    repeat (4) @(posedge clk);
    irq_error <= 1'b0;
    irq_frame <= 1'b1;
    repeat (4) @(posedge clk);
    completions = u_irq.rise_count(u_irq.COMPLETION);
    errors      = u_irq.rise_count(u_irq.ERROR);
    frames      = u_irq.rise_count(u_irq.FRAME);
    if (completions != 5 || errors != 1 || frames != 1)
      $fatal(1, "interrupt rises counted %0d %0d %0d", completions, errors, frames);
    if (!u_irq.level(u_irq.FRAME) || u_irq.level(u_irq.ERROR)) $fatal(1, "interrupt levels wrong");

    // history, with margins for the order of processes on one edge
    now = u_irq.cycle;
    frame_now    = u_irq.level_at(u_irq.FRAME, now);
    frame_before = u_irq.level_at(u_irq.FRAME, now - 10);
    error_before = u_irq.level_at(u_irq.ERROR, now - 6);
    if (!frame_now || frame_before || !error_before) $fatal(1, "interrupt history wrong");

    fork
      begin
        repeat (10) @(posedge clk);
        irq_error <= 1'b1;
      end
    join_none
    u_irq.wait_rise(u_irq.ERROR, 100, seen);
    if (!seen || u_irq.rise_count(u_irq.ERROR) != 2) $fatal(1, "error interrupt rise missed");
    u_irq.wait_rise(u_irq.COMPLETION, 50, seen);
    if (seen) $fatal(1, "completion interrupt rise reported without one");
  endtask

  // configuration
  task automatic read_config(input string path);
    int           file;
    string        line;
    string        key;
    logic  [63:0] first;
    logic  [63:0] second;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, "%s %h %h", key, first, second) != 3) $fatal(1, "bad config '%s'", line);
      case (key)
        "jitter":   config_jitter = first;
        "host_bad": config_host_bad = first;
        "mem_bad":  config_mem_bad = first;
        "preload": begin
          preload_base  = addr_t'(first);
          preload_words = second;
        end
        "read_error": begin
          read_error_lo = addr_t'(first);
          read_error_hi = addr_t'(second);
        end
        "write_error": begin
          write_error_lo = addr_t'(first);
          write_error_hi = addr_t'(second);
        end
        default:    $fatal(1, "unknown config key %s", key);
      endcase
    end
    $fclose(file);
  endtask

  initial begin
    rst_n           = 1'b0;
    host_rst_n      = 1'b0;
    cycle           = 0;
    next_tag        = 0;
    raw_address     = 0;
    hold_responses  = 0;
    r_previous_done = 1;
    slave_stall     = 0;
    slave_mute      = 0;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "+outdir=<dir> is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = {32'h510e_527f, seed} ^ 64'h9b05_688c_2b3e_6c1f;
    u_host.reseed(seed * 3 + 1);
    u_mem.reseed(seed * 5 + 2);
    u_ant_jitter.reseed(seed * 7 + 3);
    u_ant_plain.reseed(seed * 11 + 4);

    read_config({outdir, "/config.txt"});
    u_mem.load({outdir, "/preload.hex"});
    u_mem.load_errors({outdir, "/errors.txt"});
    u_mem.add_error_range(BOTH_ERROR_LO, BOTH_ERROR_HI, 1, 1);
    for (int i = 0; i < preload_words; i++)
    if (i % 7 != 3) model[index_t'((preload_base>>4)+i)] = preload_word(preload_base + i * 16);

    repeat (8) @(posedge clk);
    rst_n      <= 1'b1;
    host_rst_n <= 1'b1;
    @(posedge clk);

    fork
      host_checks();
      antenna_checks();
      memory_checks();
      irq_checks();
    join
    memory_reset();

    u_mem.report();
    $display("TEST PASSED");
    $finish;
  end

endmodule
