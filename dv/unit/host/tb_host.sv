module tb_host;
  import bnc_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int RANDOM_JOBS = 300;

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_WC
  } access_e;

  typedef struct {
    logic [15:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } register_t;

  // descriptor as the testbench sees it
  typedef struct {
    int tag;
    int user;
    int frame_id;
    int modulation;
    int code;
    int rv;
    int new_data;
    int layer_mask;
    int last_range;
    int pass_weight;
    int max_passes;
    int num_cw;
    int e_len;
    int first[4];
    int last[4];
    longint harq_in;
    longint harq_out;
    longint out;
  } desc_t;

  // code table entry as written
  typedef struct {
    int rows;
    int columns;
    int lift;
    int nnz;
    int max_iter;
    int k0[4];
    bit valid;
  } code_model_t;

  typedef struct {
    longint base;
    longint limit;
    bit     enable;
    int     quota;
    int     budget;
  } user_model_t;

  logic clk;
  logic rst_n;
  logic unit_rst_n;
  logic port_rst_n;

  // dut ports
  logic awvalid;
  logic awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq_completion;
  logic irq_error;
  logic irq_frame;
  logic enable;
  logic armed_valid;
  frame_cfg_t armed_cfg;
  logic armed_take;
  logic start_room;
  frame_event_t frame_event;
  chan_frame_t chan_frame;
  user_cfg_t [NUM_USERS-1:0] users;
  code_write_t code_write;
  logic [CRC_W-1:0] crc_poly;
  logic [15:0] noise_floor;
  cycle_t watchdog_limit;
  cycle_t latency_budget;
  cycle_t cycle;
  job_alloc_t [NUM_JOBS-1:0] jobs;
  logic job_valid;
  logic job_ready;
  host_job_t job;
  logic abort_valid;
  logic [15:0] abort_tag;
  logic abort_miss;
  logic compl_valid;
  logic compl_ready;
  completion_t compl;

  // environment
  register_t registers[$];
  code_model_t codes[NUM_CODES];
  user_model_t user_model[NUM_USERS];
  frame_cfg_t armed_model;
  bit armed_model_valid;
  int started_id;
  bit started;
  host_job_t received[$];
  code_write_t forwarded[$];
  int abort_pulses;
  logic [15:0] abort_last_tag;
  int scheduler_ready_percent;
  bit in_reset;
  int checks;
  int reset_epoch;
  logic [31:0] random_state;
  int seed;

  bnc_host u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axil_awvalid(awvalid),
      .o_s_axil_awready(awready),
      .i_s_axil_awaddr (awaddr),
      .i_s_axil_awprot (awprot),
      .i_s_axil_wvalid (wvalid),
      .o_s_axil_wready (wready),
      .i_s_axil_wdata  (wdata),
      .i_s_axil_wstrb  (wstrb),
      .o_s_axil_bvalid (bvalid),
      .i_s_axil_bready (bready),
      .o_s_axil_bresp  (bresp),
      .i_s_axil_arvalid(arvalid),
      .o_s_axil_arready(arready),
      .i_s_axil_araddr (araddr),
      .i_s_axil_arprot (arprot),
      .o_s_axil_rvalid (rvalid),
      .i_s_axil_rready (rready),
      .o_s_axil_rdata  (rdata),
      .o_s_axil_rresp  (rresp),
      .o_irq_completion(irq_completion),
      .o_irq_error     (irq_error),
      .o_irq_frame     (irq_frame),
      .o_enable        (enable),
      .o_armed_valid   (armed_valid),
      .o_armed_cfg     (armed_cfg),
      .i_armed_take    (armed_take),
      .i_start_room    (start_room),
      .i_event         (frame_event),
      .i_chan_frame    (chan_frame),
      .o_users         (users),
      .o_code_write    (code_write),
      .o_crc_poly      (crc_poly),
      .o_noise_floor   (noise_floor),
      .o_watchdog_limit(watchdog_limit),
      .o_latency_budget(latency_budget),
      .o_cycle         (cycle),
      .i_jobs          (jobs),
      .o_job_valid     (job_valid),
      .i_job_ready     (job_ready),
      .o_job           (job),
      .o_abort_valid   (abort_valid),
      .o_abort_tag     (abort_tag),
      .i_abort_miss    (abort_miss),
      .i_compl_valid   (compl_valid),
      .o_compl_ready   (compl_ready),
      .i_compl         (compl)
  );

  bnc_axil_host #(
      .SEED(21)
  ) u_axil (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awaddr (awaddr),
      .o_awprot (awprot),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_araddr (araddr),
      .o_arprot (arprot),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rdata  (rdata),
      .i_rresp  (rresp)
  );

  bnc_watchdog #(
      .LIMIT(20000)
  ) u_watchdog (
      .i_clk (clk),
      .i_kick((bvalid && bready) || (rvalid && rready) || in_reset)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int draw(input int low, input int high);
    return low + int'(next_random() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return draw(0, 99) < percent;
  endfunction

  // register access
  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    u_axil.write32(addr, data, resp);
    if (resp !== OKAY && !u_axil.last_aborted) $fatal(1, "write %h answered %0d", addr, resp);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_axil.read32(addr, data, resp);
    if (resp !== OKAY) $fatal(1, "read %h answered %0d", addr, resp);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value,
                             input logic [31:0] mask, input string what);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      $fatal(1, "%s: read %h gave %h, expected %h under %h", what, addr, data, value, mask);
    end
    checks++;
  endtask

  // the scheduler's side: admits jobs into a job table, with random backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      job_ready <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        received.push_back(job);
        if (!job.late && job.reason == INVALID_NONE) begin
          int slot;
          slot = -1;
          for (int index = NUM_JOBS - 1; index >= 0; index--) if (!jobs[index].valid) slot = index;
          if (slot < 0) $fatal(1, "testbench job table full");
          jobs[slot] <= '0;
          jobs[slot].valid <= 1'b1;
          jobs[slot].frame_id <= job.desc.frame_id;
          jobs[slot].user <= job.desc.user;
          jobs[slot].layer_mask <= job.desc.layer_mask;
          jobs[slot].last_range <= job.desc.last_range;
          jobs[slot].ranges <= job.desc.ranges;
          jobs[slot].num_cw <= job.desc.num_cw;
          jobs[slot].code <= job.desc.code;
        end
      end
      job_ready <= chance(scheduler_ready_percent);
    end
  end

  always @(posedge clk) begin
    abort_miss <= 1'b0;
    if (rst_n && abort_valid) begin
      abort_pulses++;
      abort_last_tag = abort_tag;
      abort_miss <= 1'b1;
      for (int index = 0; index < NUM_JOBS; index++) begin
        if (jobs[index].valid && !jobs[index].stopped && abort_tag == 16'(index + 16'h7000)) begin
          abort_miss <= 1'b0;
        end
      end
    end
    if (rst_n && code_write.valid) forwarded.push_back(code_write);
  end

  // The unit registers its reset, while its AXI4-Lite handshakes and
  // interrupts also drop with rst_n itself.
  always @(posedge clk) unit_rst_n <= rst_n;

  assign port_rst_n = rst_n && unit_rst_n;

  // nothing is accepted or offered in reset
  always @(posedge clk) begin
    if (!port_rst_n && (awready || wready || arready || bvalid || rvalid || irq_completion ||
        irq_error || irq_frame)) begin
      $fatal(1, "host port active in reset");
    end
    if (!unit_rst_n && (job_valid || compl_ready || abort_valid || armed_valid)) begin
      $fatal(1, "host active in reset");
    end
  end

  // ingress side
  task automatic frame_start();
    @(posedge clk);
    frame_event <= '0;
    if (armed_valid) begin
      armed_take <= 1'b1;
      frame_event.valid <= 1'b1;
      frame_event.kind <= EVENT_FRAME_START;
      frame_event.cfg <= armed_cfg;
      started = 1;
      started_id = int'(armed_cfg.frame_id);
    end else begin
      frame_event.valid <= 1'b1;
      frame_event.kind  <= EVENT_FRAME_DROP;
    end
    @(posedge clk);
    armed_take  <= 1'b0;
    frame_event <= '0;
    @(posedge clk);
  endtask

  // a frame start that the ingress refused because every frame record was in use
  task automatic frame_refuse();
    @(posedge clk);
    if (!armed_valid) $fatal(1, "refused frame start with nothing armed");
    armed_take <= 1'b1;
    frame_event <= '0;
    frame_event.valid <= 1'b1;
    frame_event.kind <= EVENT_FRAME_REFUSED;
    frame_event.cfg <= armed_cfg;
    started = 1;
    started_id = int'(armed_cfg.frame_id);
    @(posedge clk);
    armed_take  <= 1'b0;
    frame_event <= '0;
    @(posedge clk);
  endtask

  task automatic frame_event_send(input event_kind_e kind, input int overflow);
    @(posedge clk);
    frame_event <= '0;
    frame_event.valid <= 1'b1;
    frame_event.kind <= kind;
    frame_event.overflow_count <= 16'(overflow);
    @(posedge clk);
    frame_event <= '0;
  endtask

  // channel estimator report of one frame
  task automatic chan_report(input logic [7:0] frame_id, input logic [31:0] noise, input bit lost);
    @(posedge clk);
    chan_frame <= '0;
    chan_frame.valid <= 1'b1;
    chan_frame.cfg.frame_id <= frame_id;
    chan_frame.noise_var <= noise;
    chan_frame.lost <= lost;
    @(posedge clk);
    chan_frame <= '0;
  endtask

  // frame configuration
  task automatic set_config(input int frame_id, input int fft, input int cp, input int symbols,
                            input int sc, input int layers, input int zc_length, input int zc_root,
                            input int taps);
    write(REG_FRAME_CFG0, 32'(frame_id) | 32'(fft) << 8 | 32'(cp) << 16);
    write(REG_FRAME_CFG1, 32'(symbols) | 32'(sc) << 8 | 32'(layers) << 24);
    write(REG_FRAME_CFG2, 32'(zc_length) | 32'(zc_root) << 16);
    write(REG_FRAME_CFG3, 32'(taps));
  endtask

  function automatic bit config_valid(input int fft, input int cp, input int symbols, input int sc,
                                      input int layers, input int zc_length, input int zc_root,
                                      input int taps);
    int n;
    if (fft > 2) return 0;
    n = 512 << fft;
    if (cp < n / 32 || cp > n / 4) return 0;
    if (symbols < 1 || symbols > 13) return 0;
    if (sc % 64 != 0 || sc < 64 || sc > 1600 || sc > n - n / 8) return 0;
    if (layers < 1 || layers > 4) return 0;
    if (zc_length < 2 || zc_root < 1 || zc_root >= zc_length) return 0;
    if (taps < 1 || taps > 7 * n / 32) return 0;
    return 1;
  endfunction

  task automatic commit_config(input int frame_id, input int fft, input int cp, input int symbols,
                               input int sc, input int layers);
    set_config(frame_id, fft, cp, symbols, sc, layers, 839, 25, 64);
    write(REG_FRAME_COMMIT, 32'h1);
    expect_read(REG_FRAME_ARMED, 32'h8000_0000 | 32'(frame_id), '1, "armed after commit");
    armed_model = '0;
    armed_model.frame_id = 8'(frame_id);
    armed_model.num_symbols = 4'(symbols);
    armed_model.num_sc = 11'(sc);
    armed_model.num_layers = 3'(layers);
    armed_model_valid = 1;
  endtask

  // code table
  task automatic load_code(input int entry, input int rows, input int columns, input int lift,
                           input int max_iter);
    int count;
    count = 0;
    codes[entry].rows = rows;
    codes[entry].columns = columns;
    codes[entry].lift = lift;
    codes[entry].max_iter = max_iter;
    for (int rv = 0; rv < 4; rv++) codes[entry].k0[rv] = (rv * columns * lift) / 4;
    // a dense lower block: each row uses its own and every information column
    for (int row = 0; row < rows; row++) begin
      for (int column = 0; column < columns; column++) begin
        if (column < columns - rows || column == columns - rows + row) begin
          write(REG_CODE_BASE + 16'(entry) * REG_CODE_STRIDE + REG_CODE_CIRCULANT + 16'(count * 4),
                32'(column) | 32'(row) << 8 | 32'((row * 7 + column) % lift) << 16);
          count++;
        end
      end
    end
    codes[entry].nnz = count;
    write(REG_CODE_BASE + 16'(entry) * REG_CODE_STRIDE,
          32'(rows) | 32'(columns) << 8 | 32'(lift) << 16);
    write(REG_CODE_BASE + 16'(entry) * REG_CODE_STRIDE + 4, 32'(count) | 32'(max_iter) << 16);
    write(REG_CODE_BASE + 16'(entry) * REG_CODE_STRIDE + 8,
          32'(codes[entry].k0[0]) | 32'(codes[entry].k0[1]) << 16);
    write(REG_CODE_BASE + 16'(entry) * REG_CODE_STRIDE + 12,
          32'(codes[entry].k0[2]) | 32'(codes[entry].k0[3]) << 16);
    write(REG_CODE_CTRL, 32'(entry) | 32'h100);
    expect_read(REG_CODE_STATUS, 32'(1 << entry), 32'(1 << entry) | 32'h000F_0000,
                "code entry valid");
    codes[entry].valid = 1;
  endtask

  // users
  task automatic set_user(input int user, input bit user_enable, input longint base,
                          input longint limit, input int budget);
    logic [15:0] at;
    at = REG_USER_BASE + 16'(user) * REG_USER_STRIDE;
    write(at, 32'(user_enable) | 32'(user + 10) << 16);
    write(at + 4, base[31:0]);
    write(at + 8, 32'(base[39:32]));
    write(at + 12, limit[31:0]);
    write(at + 16, 32'(limit[39:32]));
    write(at + 20, 32'(budget));
    user_model[user].enable = user_enable;
    user_model[user].base   = base;
    user_model[user].limit  = limit;
    user_model[user].budget = budget;
  endtask

  // validation reference
  function automatic int qm_of(input int modulation);
    return 2 * (modulation + 1);
  endfunction

  function automatic bit outside(input longint addr, input longint bytes, input int user);
    return addr % 16 != 0 || addr < user_model[user].base || addr + bytes > user_model[user].limit;
  endfunction

  function automatic invalid_reason_e expected_reason(input desc_t desc);
    int qm;
    int layers;
    int span;
    longint info_bits;
    longint ncb;
    longint out_bytes;
    longint harq_bytes;
    bit ranges_ok;
    bit overlap;
    bit duplicate;
    code_model_t code;
    code = codes[desc.code];
    qm = qm_of(desc.modulation);
    layers = $countones(desc.layer_mask);
    span = 0;
    ranges_ok = 1;
    for (int r = 0; r <= desc.last_range; r++) begin
      if (desc.first[r] > desc.last[r] || desc.last[r] >= int'(armed_model.num_sc)) ranges_ok = 0;
      if (r > 0 && desc.first[r] <= desc.last[r-1]) ranges_ok = 0;
      span += desc.last[r] - desc.first[r] + 1;
    end
    overlap   = 0;
    duplicate = 0;
    for (int index = 0; index < NUM_JOBS; index++) begin
      if (jobs[index].valid && int'(jobs[index].frame_id) == desc.frame_id) begin
        if (int'(jobs[index].user) == desc.user) duplicate = 1;
        if ((int'(jobs[index].layer_mask) & desc.layer_mask) != 0) begin
          for (int a = 0; a <= desc.last_range; a++) begin
            for (int b = 0; b <= int'(jobs[index].last_range); b++) begin
              if (desc.first[a] <= int'(jobs[index].ranges[b].last) &&
                  int'(jobs[index].ranges[b].first) <= desc.last[a])
                overlap = 1;
            end
          end
        end
      end
    end
    info_bits = longint'(code.columns - code.rows) * code.lift;
    ncb = longint'(code.columns) * code.lift;
    out_bytes = longint'(desc.num_cw) * ((info_bits + 127) / 128) * 16;
    harq_bytes = longint'(desc.num_cw) * ((ncb + 15) / 16) * 16;
    if (!user_model[desc.user].enable) return INVALID_USER;
    if (!code.valid) return INVALID_CODE;
    if (desc.layer_mask == 0 || desc.layer_mask >= (1 << armed_model.num_layers))
      return INVALID_LAYERS;
    if (!ranges_ok) return INVALID_RANGES;
    if (overlap) return INVALID_OVERLAP;
    if (duplicate) return INVALID_DUPLICATE;
    if (desc.num_cw == 0) return INVALID_COUNT;
    if (desc.e_len == 0 || desc.e_len % qm != 0 || desc.e_len / qm >= 16384) return INVALID_LENGTH;
    if (longint'(desc.e_len) > (desc.new_data ? 66 : 61) * ncb) return INVALID_E_RANGE;
    if (longint'(desc.num_cw) * desc.e_len !=
        longint'(armed_model.num_symbols) * span * layers * qm)
      return INVALID_CAPACITY;
    if (desc.max_passes == 0) return INVALID_PASSES;
    if (outside(
            desc.out, out_bytes, desc.user
        ) || outside(
            desc.harq_out, harq_bytes, desc.user
        ) || (desc.new_data == 0 && outside(
            desc.harq_in, harq_bytes, desc.user
        )))
      return INVALID_WINDOW;
    if (desc.new_data == 0 && desc.harq_in < desc.harq_out + harq_bytes &&
        desc.harq_out < desc.harq_in + harq_bytes)
      return INVALID_HARQ;
    if (user_model[desc.user].budget != 32'hFF_FFFF &&
        longint'(desc.num_cw) * code.nnz * code.max_iter >
        longint'(user_model[desc.user].budget) * armed_model.num_symbols)
      return INVALID_BUDGET;
    for (int r = 0; r <= desc.last_range; r++) begin
      if (desc.first[r] % 32 != 0 || (desc.last[r] + 1) % 32 != 0) return INVALID_GRID;
    end
    return INVALID_NONE;
  endfunction

  task automatic push_desc(input desc_t desc);
    logic [31:0] words[13];
    int epoch;
    words[0] = 32'(desc.tag) | 32'(desc.user) << 16 | 32'(desc.frame_id) << 20;
    words[1] = 32'(desc.modulation) | 32'(desc.code) << 2 | 32'(desc.rv) << 5 |
        32'(desc.new_data) << 7 | 32'(desc.layer_mask) << 8 | 32'(desc.last_range) << 12 |
        32'(desc.pass_weight) << 16 | 32'(desc.max_passes) << 20;
    words[2] = 32'(desc.num_cw) | 32'(desc.e_len) << 16;
    for (int r = 0; r < 4; r++) words[3+r] = 32'(desc.first[r]) | 32'(desc.last[r]) << 16;
    words[7] = desc.harq_in[31:0];
    words[8] = 32'(desc.harq_in[39:32]);
    words[9] = desc.harq_out[31:0];
    words[10] = 32'(desc.harq_out[39:32]);
    words[11] = desc.out[31:0];
    words[12] = 32'(desc.out[39:32]);
    epoch = reset_epoch;
    for (int word = 0; word < 13; word++) begin
      if (epoch != reset_epoch) return;
      write(REG_JOB_DESC + 16'(word * 4), words[word]);
    end
    if (epoch != reset_epoch) return;
    write(REG_JOB_PUSH, 32'h1);
  endtask

  // a valid descriptor for the armed frame, then the case under test changes one field
  function automatic desc_t base_desc(input int tag, input int user, input int first,
                                      input int width);
    desc_t desc;
    // the base range lies on the 32-subcarrier allocation grid
    first = first / 32 * 32;
    width = (width + 31) / 32 * 32;
    desc = '{default: 0};
    desc.tag = tag;
    desc.user = user;
    desc.frame_id = int'(armed_model.frame_id);
    desc.modulation = 1;
    desc.code = 0;
    desc.new_data = 1;
    desc.layer_mask = 1;
    desc.max_passes = 2;
    desc.pass_weight = 3;
    desc.first[0] = first;
    desc.last[0] = first + width - 1;
    desc.num_cw = 2;
    desc.e_len = int'(armed_model.num_symbols) * width * 4 / 2;
    desc.out = user_model[user].base;
    desc.harq_out = user_model[user].base + 64'h1_0000;
    desc.harq_in = user_model[user].base + 64'h2_0000;
    return desc;
  endfunction

  task automatic wait_received(input int count);
    int guard;
    guard = 0;
    while (received.size() < count) begin
      @(posedge clk);
      if (++guard > 5000) $fatal(1, "job not handed on");
    end
  endtask

  // expected reason computed when the job reaches validation, which is after every earlier job
  task automatic check_job(input desc_t desc, input bit late, input string what);
    invalid_reason_e reason;
    host_job_t got;
    reason = late ? INVALID_NONE : expected_reason(desc);
    push_desc(desc);
    wait_received(1);
    got = received.pop_front();
    if (got.late !== late || got.refused !== 1'b0 || got.reason !== reason ||
        int'(got.desc.tag) != desc.tag ||
        int'(got.desc.num_cw) != desc.num_cw || int'(got.desc.e_len) != desc.e_len ||
        got.desc.out_addr !== 40'(desc.out) || int'(got.desc.ranges[0].last) != desc.last[0]) begin
      $fatal(1, "%s: job %0d late %b reason %0d, expected late %b reason %0d", what, desc.tag,
             got.late, got.reason, late, reason);
    end
    if (!late && reason == INVALID_NONE) begin
      longint info_bits;
      longint ncb;
      info_bits = longint'(codes[desc.code].columns - codes[desc.code].rows) * codes[desc.code].lift;
      ncb = longint'(codes[desc.code].columns) * codes[desc.code].lift;
      if (int'(got.out_beats) != (info_bits + 127) / 128 || int'(got.harq_beats) != (ncb + 15) / 16) begin
        $fatal(1, "%s: beats %0d %0d", what, got.out_beats, got.harq_beats);
      end
    end
    checks++;
  endtask

  // directed cases state their reason, which the reference must agree with
  task automatic check_reason(input desc_t desc, input invalid_reason_e wanted, input string what);
    if (expected_reason(desc) != wanted) begin
      $fatal(1, "%s: reference gives reason %0d, the case wants %0d", what, expected_reason(desc),
             wanted);
    end
    check_job(desc, 1'b0, what);
  endtask

  // completions pushed by the scheduler side, in a clocked driver
  completion_t compl_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      compl_valid <= 1'b0;
    end else begin
      if (compl_valid && compl_ready) begin
        void'(compl_queue.pop_front());
        compl_valid <= 1'b0;
      end else if (!compl_valid && compl_queue.size() != 0) begin
        compl_valid <= 1'b1;
        compl <= compl_queue[0];
      end
    end
  end

  task automatic push_completion(input completion_t record);
    compl_queue.push_back(record);
    while (compl_queue.size() != 0) @(posedge clk);
  endtask

  function automatic completion_t make_completion(input int index);
    completion_t record;
    record = '0;
    record.tag = 16'(index * 77 + 5);
    record.user = 4'(index % 16);
    record.status = status_e'(index % 10);
    record.frame_id = 8'(index + 3);
    record.num_cw = 9'(index + 1);
    record.crc_pass = 9'(index);
    record.decode_fail = 9'(index % 3);
    record.passes = 16'(index * 3 + 1);
    record.overflow_count = 16'(index * 5);
    record.drop_count = 16'(index % 4);
    record.window_count = 8'(index % 2);
    record.read_error_count = 8'(index % 3);
    record.write_error_count = 8'(index % 5);
    record.invalid_reason = invalid_reason_e'(index % 14);
    record.harq_valid = index[0];
    record.data_valid = index[1];
    record.input_error = index[2];
    record.first_pass_time = 32'(index) * 32'h0101_0101;
    record.done_time = ~(32'(index) * 32'h0101_0101);
    record.extra_passes = 16'(index * 11);
    record.slot_drop_count = 8'(index * 9 + 1);
    return record;
  endfunction

  task automatic expect_completion(input completion_t record);
    logic [31:0] words[8];
    words[0] = {record.frame_id, record.status, record.user, record.tag};
    words[1] = {7'b0, record.crc_pass, 7'b0, record.num_cw};
    words[2] = {record.passes, 7'b0, record.decode_fail};
    words[3] = {record.drop_count, record.overflow_count};
    words[4] = {
      1'b0,
      record.input_error,
      record.data_valid,
      record.harq_valid,
      record.invalid_reason,
      record.write_error_count,
      record.read_error_count,
      record.window_count
    };
    words[5] = record.first_pass_time;
    words[6] = record.done_time;
    words[7] = {8'b0, record.slot_drop_count, record.extra_passes};
    for (int word = 0; word < 8; word++) begin
      expect_read(REG_COMPL_ENTRY + 16'(word * 4), words[word], '1, "completion word");
    end
  endtask

  task automatic reset_host(input int cycles);
    reset_epoch++;
    in_reset = 1;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    jobs = '0;
    received.delete();
    forwarded.delete();
    compl_queue.delete();
    armed_take = 1'b0;
    start_room = 1'b1;
    frame_event = '0;
    chan_frame = '0;
    armed_model_valid = 0;
    started = 0;
    for (int entry = 0; entry < NUM_CODES; entry++) codes[entry].valid = 0;
    for (int user = 0; user < NUM_USERS; user++) user_model[user] = '{default: 0};
    for (int user = 0; user < NUM_USERS; user++) user_model[user].budget = 32'hFF_FFFF;
    #0.5 rst_n = 1'b1;
    in_reset = 0;
  endtask

  task automatic add_register(input logic [15:0] addr, input access_e access,
                              input logic [31:0] reset, input logic [31:0] mask);
    registers.push_back('{addr: addr, access : access, reset: reset, mask: mask});
  endtask

  // register table from the specification
  task automatic build_register_table();
    add_register(REG_ID, ACCESS_RO, 32'h424E_4301, '1);
    add_register(REG_CTRL, ACCESS_RW, 0, 32'h1);
    add_register(REG_STATUS, ACCESS_RO, 0, '1);
    add_register(REG_IRQ_STATUS, ACCESS_W1C, 0, '1);
    add_register(REG_IRQ_ENABLE, ACCESS_RW, 0, 32'hF);
    add_register(REG_ERR_STATUS, ACCESS_W1C, 0, '1);
    add_register(REG_FRAME_CFG0, ACCESS_RW, 0, 32'h03FF_03FF);
    add_register(REG_FRAME_CFG1, ACCESS_RW, 0, 32'h0707_FF0F);
    add_register(REG_FRAME_CFG2, ACCESS_RW, 0, 32'h07FF_07FF);
    add_register(REG_FRAME_CFG3, ACCESS_RW, 0, 32'h0000_03FF);
    add_register(REG_FRAME_ARMED, ACCESS_RO, 0, '1);
    add_register(REG_FRAME_CURRENT, ACCESS_RO, 0, '1);
    add_register(REG_WATCHDOG, ACCESS_RW, 32'h0004_0000, '1);
    add_register(REG_LATENCY, ACCESS_RW, 32'd33792, '1);
    add_register(REG_CRC_POLY, ACCESS_RW, 32'h0086_4CFB, 32'h00FF_FFFF);
    add_register(REG_COMPL_THRESH, ACCESS_RW, 1, 32'h3F);
    add_register(REG_NOISE_FLOOR, ACCESS_RW, 4, 32'hFFFF);
    add_register(REG_CODE_STATUS, ACCESS_RO, 0, '1);
    add_register(REG_FRAME_DROPS, ACCESS_RO, 0, '1);
    add_register(REG_OVERFLOWS, ACCESS_RO, 0, '1);
    add_register(REG_NOISE_FRAME, ACCESS_RO, 0, '1);
    add_register(REG_NOISE_VAR, ACCESS_RO, 0, '1);
    add_register(REG_FRAME_REFUSALS, ACCESS_RO, 0, '1);
    for (int word = 0; word < 13; word++)
      add_register(REG_JOB_DESC + 16'(word * 4), ACCESS_RW, 0, '1);
    for (int word = 13; word < 16; word++)
      add_register(REG_JOB_DESC + 16'(word * 4), ACCESS_RO, 0, '1);
    add_register(REG_JOB_LEVEL, ACCESS_RO, 0, '1);
    for (int word = 0; word < 8; word++)
      add_register(REG_COMPL_ENTRY + 16'(word * 4), ACCESS_RO, 0, '1);
    add_register(REG_COMPL_LEVEL, ACCESS_RO, 0, '1);
    for (int user = 0; user < NUM_USERS; user += 5) begin
      logic [15:0] at;
      at = REG_USER_BASE + 16'(user) * REG_USER_STRIDE;
      add_register(at, ACCESS_RW, 0, 32'h03FF_0001);
      add_register(at + 4, ACCESS_RW, 0, '1);
      add_register(at + 8, ACCESS_RW, 0, 32'hFF);
      add_register(at + 12, ACCESS_RW, 0, '1);
      add_register(at + 16, ACCESS_RW, 0, 32'hFF);
      add_register(at + 20, ACCESS_RW, 32'h00FF_FFFF, 32'h00FF_FFFF);
      add_register(at + 24, ACCESS_WC, 0, '1);
      add_register(at + 28, ACCESS_WC, 0, '1);
      add_register(REG_USER_SLOT_DROPS + 16'(user * 4), ACCESS_WC, 0, '1);
    end
  endtask

  task automatic check_registers();
    foreach (registers[index]) begin
      register_t entry;
      logic [31:0] pattern;
      entry = registers[index];
      expect_read(entry.addr, entry.reset, '1, "reset value");
      pattern = (index % 2 == 0) ? 32'hFFFF_FFFF : 32'hA5C3_5A3C;
      write(entry.addr, pattern);
      case (entry.access)
        ACCESS_RW: expect_read(entry.addr, pattern & entry.mask, '1, "read back");
        default:   expect_read(entry.addr, entry.reset, '1, "read only");
      endcase
      if (entry.access == ACCESS_RW) write(entry.addr, entry.reset);
    end
  endtask

  task automatic refusal_checks();
    desc_t desc;
    host_job_t got;
    int ready_percent;
    ready_percent = scheduler_ready_percent;
    expect_read(REG_STATUS, 32'h0, 32'h40, "frame records not full");
    start_room = 1'b0;
    expect_read(REG_STATUS, 32'h40, 32'h40, "frame records full");
    write(REG_ERR_STATUS, '1);
    write(REG_IRQ_STATUS, '1);
    expect_read(REG_FRAME_REFUSALS, 32'd0, '1, "no frame refused yet");

    // a job offered for the frame when it is refused goes back to binding and is late
    commit_config(50, 2, 64, 2, 1600, 4);
    scheduler_ready_percent = 0;
    desc = base_desc(900, 1, 200, 10);
    desc.frame_id = 50;
    push_desc(desc);
    while (!job_valid) @(posedge clk);
    repeat (5) @(posedge clk);
    if (received.size() != 0) $fatal(1, "job handed on while the scheduler was not ready");
    frame_refuse();
    scheduler_ready_percent = 100;
    wait_received(1);
    got = received.pop_front();
    if (!got.late || !got.refused || got.reason != INVALID_NONE || int'(got.desc.tag) != 900) begin
      $fatal(1, "job offered for a refused frame: tag %0d late %b refused %b reason %0d",
             got.desc.tag, got.late, got.refused, got.reason);
    end
    checks++;
    expect_read(REG_FRAME_ARMED, 32'h0000_0032, '1, "refused frame takes the configuration");
    expect_read(REG_FRAME_CURRENT, 32'h8000_0032, '1, "refused frame is current");
    expect_read(REG_STATUS, 32'h42, 32'h43, "started, not armed, records full");
    expect_read(REG_FRAME_REFUSALS, 32'd1, '1, "one frame refused");
    expect_read(REG_FRAME_DROPS, 32'd1, '1, "a refusal is not a drop");
    expect_read(REG_ERR_STATUS, 32'h800, '1, "refusal error, and no other");
    expect_read(REG_IRQ_STATUS, 32'h6, 32'hE, "frame start and error interrupts, no frame end");
    if (!irq_error || !irq_frame) $fatal(1, "interrupts low after a refused frame");

    // a job pushed after the refusal is marked too, one of an older frame is only late
    desc = base_desc(901, 2, 200, 10);
    desc.frame_id = 50;
    push_desc(desc);
    wait_received(1);
    got = received.pop_front();
    if (!got.late || !got.refused || int'(got.desc.tag) != 901) begin
      $fatal(1, "job pushed after its frame was refused: late %b refused %b", got.late,
             got.refused);
    end
    checks++;
    desc = base_desc(902, 2, 200, 10);
    desc.frame_id = 30;
    check_job(desc, 1'b1, "late, older frame that was not refused");

    // a second refusal counts again, and a frame start with room starts the next frame
    write(REG_ERR_STATUS, 32'h800);
    write(REG_IRQ_STATUS, '1);
    commit_config(51, 2, 64, 2, 1600, 4);
    frame_refuse();
    expect_read(REG_FRAME_REFUSALS, 32'd2, '1, "two frames refused");
    expect_read(REG_FRAME_CURRENT, 32'h8000_0033, '1, "second refused frame is current");
    expect_read(REG_ERR_STATUS, 32'h800, '1, "refusal error again");
    write(REG_ERR_STATUS, '1);
    write(REG_IRQ_STATUS, '1);
    start_room = 1'b1;
    expect_read(REG_STATUS, 32'h0, 32'h40, "frame records free again");
    commit_config(52, 2, 64, 2, 1600, 4);
    frame_start();
    expect_read(REG_FRAME_CURRENT, 32'h8000_0034, '1, "next frame starts");
    expect_read(REG_FRAME_REFUSALS, 32'd2, '1, "a started frame is not counted");
    expect_read(REG_ERR_STATUS, 32'h0, '1, "no error for a started frame");
    write(REG_IRQ_STATUS, '1);

    // committing a refused identifier again clears its mark, so its jobs bind as usual
    commit_config(50, 2, 64, 2, 1600, 4);
    desc = base_desc(903, 3, 200, 10);
    desc.frame_id = 50;
    check_job(desc, 1'b0, "refused identifier committed again");
    commit_config(53, 2, 64, 2, 1600, 4);
    frame_start();
    desc = base_desc(904, 3, 200, 10);
    desc.frame_id = 50;
    check_job(desc, 1'b1, "late after the identifier was committed again");
    write(REG_IRQ_STATUS, '1);
    scheduler_ready_percent = ready_percent;
  endtask

  task automatic check_unmapped();
    logic [15:0] holes[$] = '{
        16'h001C,
        16'h003C,
        16'h0070,
        16'h0100,
        16'h01FC,
        16'h0248,
        16'h0328,
        16'h0640,
        16'h1000,
        16'h3FFC,
        16'h4020,
        16'h43FC,
        16'h4820,
        16'h8000,
        16'hFFFC
    };
    foreach (holes[index]) begin
      logic [ 1:0] resp;
      logic [31:0] data;
      u_axil.write32(holes[index], 32'hFFFF_FFFF, resp);
      if (resp !== SLVERR) $fatal(1, "write to hole %h answered %0d", holes[index], resp);
      u_axil.read32(holes[index], data, resp);
      if (resp !== SLVERR || data !== '0)
        $fatal(1, "read of hole %h answered %0d", holes[index], resp);
      checks++;
    end
  endtask

  logic [31:0] data;
  desc_t desc;
  int tag;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 9;
    random_state = 32'(seed) ^ 32'h6C8E_9CF5;
    checks = 0;
    abort_pulses = 0;
    scheduler_ready_percent = 60;
    compl = '0;

    // An access in the first cycle after reset. The read is offered from the
    // first cycle with rst_n high, in which the unit is still in reset, and
    // must be taken in the next one.
    fork
      reset_host(5);
      begin
        @(posedge rst_n);
        u_axil.set_delays(0, 0);
        expect_read(REG_ID, 32'h424E_4301, '1, "first access after reset");
      end
      begin
        @(posedge rst_n);
        repeat (2) @(posedge clk);
        if (!(arvalid && arready)) $fatal(1, "read not taken in the first cycle after reset");
      end
    join
    u_axil.set_delays(2, 2);

    // reset values, access types and holes
    build_register_table();
    check_registers();
    check_unmapped();
    expect_read(REG_CYCLE, 32'h0, 32'h0, "cycle");
    begin
      logic [31:0] first_cycle;
      logic [31:0] second_cycle;
      read(REG_CYCLE, first_cycle);
      read(REG_CYCLE, second_cycle);
      if (second_cycle - first_cycle < 2 || second_cycle - first_cycle > 40) begin
        $fatal(1, "cycle counter moved by %0d", second_cycle - first_cycle);
      end
    end
    write(REG_WATCHDOG, 32'd12345);
    write(REG_LATENCY, 32'd999);
    write(REG_CRC_POLY, 32'h0012_3456);
    write(REG_NOISE_FLOOR, 32'h0000_0077);
    write(REG_CTRL, 32'h1);
    @(posedge clk);
    if (watchdog_limit !== 32'd12345 || latency_budget !== 32'd999 || crc_poly !== 24'h12_3456 ||
        noise_floor !== 16'h77 || enable !== 1'b1) begin
      $fatal(1, "register outputs do not follow the registers");
    end

    // frame commit: every rule, then arming, replacement and the frame start
    begin
      int cases[$][8] = '{
          '{1, 2, 64, 13, 1600, 4, 839, 25},
          '{2, 0, 16, 1, 448, 1, 139, 3},
          '{3, 3, 64, 13, 1600, 4, 839, 25},
          '{4, 2, 63, 13, 1600, 4, 839, 25},
          '{5, 2, 513, 13, 1600, 4, 839, 25},
          '{6, 0, 128, 0, 448, 1, 139, 3},
          '{7, 0, 128, 14, 448, 1, 139, 3},
          '{8, 0, 128, 2, 449, 1, 139, 3},
          '{9, 0, 128, 2, 450, 1, 139, 3},
          '{10, 2, 64, 2, 1602, 1, 139, 3},
          '{11, 1, 32, 2, 896, 0, 139, 3},
          '{12, 1, 32, 2, 896, 5, 139, 3},
          '{13, 1, 32, 2, 896, 2, 139, 139},
          '{14, 1, 32, 2, 896, 2, 139, 0},
          '{15, 1, 256, 2, 896, 2, 2, 1},
          '{17, 1, 32, 2, 895, 2, 139, 3},
          '{18, 1, 32, 2, 2, 2, 139, 3},
          '{19, 1, 32, 2, 0, 2, 139, 3},
          '{22, 2, 64, 2, 1568, 4, 839, 25}
      };
      foreach (cases[index]) begin
        bit valid;
        valid = config_valid(
            cases[index][1],
            cases[index][2],
            cases[index][3],
            cases[index][4],
            cases[index][5],
            cases[index][6],
            cases[index][7],
            64
        );
        write(REG_ERR_STATUS, '1);
        write(REG_FRAME_ARMED, 0);
        set_config(cases[index][0], cases[index][1], cases[index][2], cases[index][3],
                   cases[index][4], cases[index][5], cases[index][6], cases[index][7], 64);
        write(REG_FRAME_COMMIT, 1);
        if (valid) begin
          expect_read(REG_FRAME_ARMED, 32'h8000_0000 | 32'(cases[index][0]), '1, "armed");
          if (armed_cfg.num_sc !== 11'(cases[index][4]) || armed_cfg.cp_len !== 10'(cases[index][2])) begin
            $fatal(1, "armed configuration fields wrong");
          end
        end else begin
          expect_read(REG_ERR_STATUS, 32'h1, 32'h1, "commit invalid");
        end
      end
      // tap window limit, 7N/32
      set_config(16, 0, 16, 1, 448, 1, 139, 3, 113);
      write(REG_ERR_STATUS, '1);
      write(REG_FRAME_COMMIT, 1);
      expect_read(REG_ERR_STATUS, 32'h1, 32'h1, "tap window");
      set_config(21, 0, 16, 1, 448, 1, 139, 3, 112);
      write(REG_ERR_STATUS, '1);
      write(REG_FRAME_COMMIT, 1);
      expect_read(REG_FRAME_ARMED, 32'h8000_0015, '1, "tap window at its limit");
    end
    expect_read(REG_FRAME_ARMED, 32'h8000_0015, '1, "last valid commit stays armed");
    commit_config(20, 2, 64, 4, 1216, 4);
    expect_read(REG_STATUS, 32'h1, 32'h3, "armed, no frame yet");
    write(REG_IRQ_ENABLE, 32'hF);
    frame_start();
    expect_read(REG_FRAME_ARMED, 32'h0000_0014, '1, "taken");
    expect_read(REG_FRAME_CURRENT, 32'h8000_0014, '1, "current");
    expect_read(REG_IRQ_STATUS, 32'h4, 32'h4, "frame start interrupt");
    if (!irq_frame) $fatal(1, "frame interrupt low");
    write(REG_IRQ_STATUS, 32'h4);
    frame_event_send(EVENT_SYMBOL_DONE, 7);
    frame_event_send(EVENT_FRAME_END, 0);
    expect_read(REG_IRQ_STATUS, 32'h8, 32'hC, "frame end interrupt");
    expect_read(REG_OVERFLOWS, 32'd7, '1, "overflow count");
    expect_read(REG_ERR_STATUS, 32'h200, 32'h200, "overflow error");
    frame_start();
    expect_read(REG_FRAME_DROPS, 32'd1, '1, "frame dropped");
    expect_read(REG_ERR_STATUS, 32'h80, 32'h80, "drop error");
    frame_event_send(EVENT_PILOT_DONE, 3);
    frame_event_send(EVENT_FRAME_CUT, 0);
    expect_read(REG_ERR_STATUS, 32'h100, 32'h100, "cut error");
    expect_read(REG_OVERFLOWS, 32'd10, '1, "overflow count after cut");
    @(posedge clk);
    chan_frame <= '0;
    chan_frame.valid <= 1'b1;
    chan_frame.lost <= 1'b1;
    @(posedge clk);
    chan_frame <= '0;
    expect_read(REG_ERR_STATUS, 32'h400, 32'h400, "channel lost");
    if (!irq_error) $fatal(1, "error interrupt low");

    // pooled noise variance of the last stored estimate, a lost frame leaves it as it was
    expect_read(REG_NOISE_FRAME, 32'h0, '1, "no estimate yet");
    expect_read(REG_NOISE_VAR, 32'h0, '1, "no estimate yet");
    chan_report(8'h2A, 32'h0123_4567, 1'b0);
    expect_read(REG_NOISE_FRAME, 32'h8000_012A, '1, "noise frame");
    expect_read(REG_NOISE_VAR, 32'h0123_4567, '1, "noise variance");
    chan_report(8'h2B, 32'h0000_0BEE, 1'b1);
    expect_read(REG_NOISE_FRAME, 32'h8000_012A, '1, "noise frame after a lost frame");
    expect_read(REG_NOISE_VAR, 32'h0123_4567, '1, "noise variance after a lost frame");
    chan_report(8'h2A, 32'hFFFF_FFFF, 1'b0);
    expect_read(REG_NOISE_FRAME, 32'h8000_022A, '1, "same frame identifier, count moves");
    expect_read(REG_NOISE_VAR, 32'hFFFF_FFFF, '1, "saturated noise variance");
    for (int report = 3; report <= 256; report++) begin
      chan_report(8'(report), 32'(report) * 32'h0001_0003, 1'b0);
    end
    expect_read(REG_NOISE_FRAME, 32'h8000_0000, '1, "count wraps after 256 reports");
    expect_read(REG_NOISE_VAR, 32'd256 * 32'h0001_0003, '1, "last of 256 reports");
    write(REG_NOISE_FRAME, '1);
    write(REG_NOISE_VAR, '1);
    expect_read(REG_NOISE_VAR, 32'd256 * 32'h0001_0003, '1, "noise variance ignores writes");
    write(REG_ERR_STATUS, '1);
    write(REG_IRQ_STATUS, '1);
    expect_read(REG_IRQ_STATUS, 32'h0, 32'hE, "cleared");
    repeat (3) @(posedge clk);
    if (irq_error || irq_frame) $fatal(1, "interrupts still high after clearing");

    // code table: a valid entry, then each refusal
    load_code(0, 4, 24, 128, 8);
    load_code(1, 8, 30, 64, 10);
    load_code(2, 2, 12, 16, 4);
    expect_read(REG_CODE_BASE, 32'(4 | 24 << 8 | 128 << 16), '1, "header read back");
    expect_read(REG_CODE_BASE + REG_CODE_CIRCULANT, 32'h0, '1, "circulants read zero");
    write(REG_ERR_STATUS, '1);
    forwarded.delete();
    write(REG_CODE_BASE + 16'h0004, 32'hDEAD);
    expect_read(REG_ERR_STATUS, 32'h20, 32'h20, "write to a valid entry");
    expect_read(REG_CODE_BASE + 16'h0004, 32'(codes[0].nnz | 8 << 16), '1, "write dropped");
    if (forwarded.size() != 0) $fatal(1, "dropped code write was forwarded");
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + REG_CODE_CIRCULANT + 4, 32'h0000_0102);
    repeat (3) @(posedge clk);
    if (forwarded.size() != 1 || forwarded[0].word !== 12'(3 * 512 + 256 + 1) ||
        forwarded[0].data !== 32'h0102) begin
      $fatal(1, "code write not forwarded with its word index");
    end
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE, 32'(2 | 10 << 8 | 8 << 16));
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + 4, 32'(3 | 5 << 16));
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + 8, 32'h0);
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + 12, 32'h0);
    write(REG_ERR_STATUS, '1);
    write(REG_CODE_CTRL, 32'h103);
    expect_read(REG_CODE_STATUS, 32'h0002_0000, 32'h000F_0008, "circulant count");
    expect_read(REG_ERR_STATUS, 32'h40, 32'h40, "code refused");
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + REG_CODE_CIRCULANT, 32'h0000_0001);
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + REG_CODE_CIRCULANT + 4, 32'h0000_0000);
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + REG_CODE_CIRCULANT + 8, 32'h0000_0105);
    write(REG_CODE_CTRL, 32'h103);
    expect_read(REG_CODE_STATUS, 32'h0003_0000, 32'h000F_0008, "circulant order");
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + REG_CODE_CIRCULANT, 32'h0000_0001);
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + REG_CODE_CIRCULANT + 4, 32'h0008_0005);
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE + REG_CODE_CIRCULANT + 8, 32'h0000_0109);
    write(REG_CODE_CTRL, 32'h103);
    expect_read(REG_CODE_STATUS, 32'h0004_0000, 32'h000F_0008, "shift and column range");
    write(REG_CODE_BASE + 3 * REG_CODE_STRIDE, 32'(2 | 2 << 8 | 8 << 16));
    write(REG_CODE_CTRL, 32'h103);
    expect_read(REG_CODE_STATUS, 32'h0001_0000, 32'h000F_0008, "header range");
    write(REG_CODE_CTRL, 32'h303);
    expect_read(REG_CODE_STATUS, 32'h0006_0000, 32'h000F_0008, "bad command");

    // users
    for (int user = 0; user < NUM_USERS; user++) begin
      set_user(user, 1'b1, 64'h10_0000_0000 + 64'(user) * 64'h100_0000,
               64'h10_0000_0000 + 64'(user + 1) * 64'h100_0000, 32'hFF_FFFF);
    end
    set_user(15, 1'b0, 64'h10_0F00_0000, 64'h10_1000_0000, 32'hFF_FFFF);
    set_user(14, 1'b1, 64'h10_0E00_0000, 64'h10_0F00_0000, 1000);
    if (users[3].window_base !== 40'h10_0300_0000 || users[3].quota !== 10'd13 ||
        users[14].budget !== 24'd1000 || users[15].enable !== 1'b0) begin
      $fatal(1, "user table outputs wrong");
    end

    // jobs that wait for their frame, then are admitted when it is armed
    scheduler_ready_percent = 60;
    tag = 1;
    commit_config(30, 2, 64, 2, 1600, 4);
    frame_start();
    desc = base_desc(tag++, 0, 0, 100);
    desc.frame_id = 31;
    push_desc(desc);
    repeat (100) @(posedge clk);
    if (received.size() != 0) $fatal(1, "job for a future frame was handed on");
    expect_read(REG_STATUS, 32'h18, 32'h18, "head job waits");
    commit_config(31, 2, 64, 2, 1600, 4);
    wait_received(1);
    if (received[0].late || received[0].reason != INVALID_NONE)
      $fatal(1, "waiting job not admitted");
    void'(received.pop_front());

    // a job for a frame already started is late
    desc = base_desc(tag++, 1, 200, 10);
    desc.frame_id = 30;
    check_job(desc, 1'b1, "late, started frame");
    desc = base_desc(tag++, 1, 200, 10);
    desc.frame_id = 200;
    check_job(desc, 1'b1, "late, older frame");

    // each validation rule
    desc = base_desc(tag++, 1, 200, 10);
    check_job(desc, 1'b0, "valid");
    desc = base_desc(tag++, 8, 700, 10);
    desc.modulation = 3;
    desc.layer_mask = 15;
    desc.num_cw = 4;
    desc.e_len = 2 * 10 * 4 * 8 / 4;
    check_job(desc, 1'b0, "four layers at 256-QAM");
    desc = base_desc(tag++, 15, 400, 10);
    check_job(desc, 1'b0, "user disabled");
    desc = base_desc(tag++, 2, 400, 10);
    desc.code = 5;
    check_job(desc, 1'b0, "code not valid");
    desc = base_desc(tag++, 2, 400, 10);
    desc.layer_mask = 0;
    check_job(desc, 1'b0, "no layer");
    commit_config(32, 2, 64, 2, 1600, 2);
    desc = base_desc(tag++, 2, 400, 10);
    desc.layer_mask = 4;
    check_job(desc, 1'b0, "layer above the frame's layers");
    desc = base_desc(tag++, 2, 1000, 96);
    desc.last_range = 1;
    desc.first[1] = 0;
    desc.last[1] = 95;
    desc.num_cw = 4;
    desc.e_len = 2 * 192 * 4 / 4;
    check_job(desc, 1'b0, "descending ranges");
    desc = base_desc(tag++, 2, 100, 50);
    desc.last_range = 1;
    desc.first[1] = 140;
    desc.last[1] = 180;
    check_job(desc, 1'b0, "self-overlapping ranges");
    desc = base_desc(tag++, 2, 100, 50);
    desc.last_range = 1;
    desc.first[1] = 149;
    desc.last[1] = 160;
    check_job(desc, 1'b0, "touching ranges");
    desc = base_desc(tag++, 2, 1590, 10);
    desc.last[0] = 1600;
    check_job(desc, 1'b0, "range past K");
    desc = base_desc(tag++, 2, 100, 50);
    desc.last_range = 1;
    desc.first[1] = 151;
    desc.last[1] = 160;
    desc.e_len = 2 * 60 * 4 / 2;
    check_job(desc, 1'b0, "two ranges");
    desc = base_desc(tag++, 3, 120, 10);
    check_job(desc, 1'b0, "overlap with another job");
    desc = base_desc(tag++, 3, 120, 10);
    desc.layer_mask = 2;
    check_job(desc, 1'b0, "same subcarriers, other layer");
    desc = base_desc(tag++, 3, 300, 10);
    check_job(desc, 1'b0, "duplicate user");
    desc = base_desc(tag++, 4, 300, 10);
    desc.num_cw = 0;
    check_job(desc, 1'b0, "no codeword");
    desc = base_desc(tag++, 4, 300, 10);
    desc.e_len = 42;
    check_job(desc, 1'b0, "E not a multiple of Qm");
    desc = base_desc(tag++, 4, 300, 10);
    desc.modulation = 0;
    desc.num_cw = 1;
    desc.e_len = 32768;
    check_job(desc, 1'b0, "E over Qm too large");
    desc = base_desc(tag++, 4, 300, 10);
    desc.modulation = 2;
    desc.e_len = 2 * 10 * 6 / 2;
    check_job(desc, 1'b0, "64-QAM length");
    desc = base_desc(tag++, 5, 300, 10);
    desc.modulation = 2;
    desc.num_cw = 3;
    desc.e_len = 2 * 10 * 6 / 3;
    check_job(desc, 1'b0, "64-QAM three codewords");
    desc = base_desc(tag++, 6, 400, 10);
    desc.e_len = desc.e_len + 4;
    check_job(desc, 1'b0, "capacity");
    desc = base_desc(tag++, 6, 400, 10);
    desc.max_passes = 0;
    check_job(desc, 1'b0, "no passes");
    desc = base_desc(tag++, 6, 400, 10);
    desc.out = user_model[6].limit - 16;
    check_job(desc, 1'b0, "output past the window");
    desc = base_desc(tag++, 6, 400, 10);
    desc.harq_out = user_model[6].base - 16;
    check_job(desc, 1'b0, "harq output below the window");
    desc = base_desc(tag++, 6, 400, 10);
    desc.out = desc.out + 8;
    check_job(desc, 1'b0, "misaligned output");
    desc = base_desc(tag++, 6, 400, 10);
    desc.new_data = 0;
    desc.harq_in = user_model[6].limit;
    check_job(desc, 1'b0, "harq input outside");
    desc = base_desc(tag++, 6, 400, 10);
    desc.new_data = 1;
    desc.harq_in = 64'h77_0000_0000;
    check_job(desc, 1'b0, "harq input ignored for new data");
    desc = base_desc(tag++, 7, 400, 10);
    desc.new_data = 0;
    desc.harq_in = desc.harq_out + 16;
    check_job(desc, 1'b0, "harq buffers overlap");
    desc = base_desc(tag++, 14, 500, 10);
    check_job(desc, 1'b0, "within budget");
    desc = base_desc(tag++, 13, 500, 10);
    set_user(13, 1'b1, user_model[13].base, user_model[13].limit, 40);
    check_job(desc, 1'b0, "budget exceeded");
    set_user(13, 1'b1, user_model[13].base, user_model[13].limit, 32'hFF_FFFF);
    begin
      int work;
      desc = base_desc(tag++, 12, 520, 10);
      work = desc.num_cw * codes[desc.code].nnz * codes[desc.code].max_iter;
      set_user(12, 1'b1, user_model[12].base, user_model[12].limit,
               work / int'(armed_model.num_symbols));
      check_job(desc, 1'b0, "budget exactly met");
      desc = base_desc(tag++, 11, 540, 10);
      set_user(11, 1'b1, user_model[11].base, user_model[11].limit,
               work / int'(armed_model.num_symbols) - 1);
      check_job(desc, 1'b0, "budget short by one");
    end

    // a commit that would rebind admitted jobs is refused
    write(REG_ERR_STATUS, '1);
    set_config(32, 2, 64, 3, 1600, 2, 839, 25, 64);
    write(REG_FRAME_COMMIT, 1);
    expect_read(REG_ERR_STATUS, 32'h2, 32'h2, "commit refused");
    expect_read(REG_FRAME_ARMED, 32'h8000_0020, '1, "still armed");

    // code entry in use cannot be invalidated
    write(REG_CODE_CTRL, 32'h200);
    expect_read(REG_CODE_STATUS, 32'h0005_0101, 32'h000F_0101, "invalidate refused");
    write(REG_CODE_CTRL, 32'h202);
    expect_read(REG_CODE_STATUS, 32'h0000_0000, 32'h000F_0004, "invalidate unused entry");
    load_code(2, 2, 12, 16, 4);

    // seeded random descriptors against the reference
    for (int index = 0; index < RANDOM_JOBS; index++) begin
      int width;
      int user;
      if (index % 40 == 0) begin
        int fft;
        int n;
        fft = draw(0, 2);
        n = 512 << fft;
        jobs = '0;
        commit_config(40 + index / 40, fft, n / 32 + draw(0, 3) * 2, draw(1, 13),
                      (n - n / 8 > 1600) ? 1600 : n - n / 8, draw(1, 4));
      end
      user = draw(0, 15);
      width = draw(1, 60);
      desc = base_desc(tag++, user, draw(0, 1500), width);
      desc.code = draw(0, 3);
      desc.modulation = draw(0, 3);
      desc.layer_mask = draw(1, 15);
      desc.last_range = draw(0, 3);
      for (int r = 1; r <= desc.last_range; r++) begin
        desc.first[r] = desc.last[r-1] + draw(chance(10) ? -5 : 1, 30);
        desc.last[r]  = desc.first[r] + draw(chance(10) ? -3 : 0, 20);
      end
      desc.num_cw = draw(1, 8);
      begin
        int span;
        int capacity;
        span = 0;
        for (int r = 0; r <= desc.last_range; r++) span += desc.last[r] - desc.first[r] + 1;
        capacity = int'(armed_model.num_symbols) * span * $countones(desc.layer_mask) *
            qm_of(desc.modulation);
        desc.e_len = (capacity > 0) ? capacity / desc.num_cw : 4;
        if (chance(10)) desc.e_len = desc.e_len + draw(-3, 3);
        if (desc.e_len < 0) desc.e_len = 0;
        desc.e_len = desc.e_len % 65536;
      end
      desc.max_passes = chance(5) ? 0 : draw(1, 15);
      desc.new_data = draw(0, 1);
      desc.out = user_model[user].base + longint'(draw(0, 64)) * 4096 + (chance(5) ? 8 : 0);
      desc.harq_out = user_model[user].base + 64'h40_0000 + longint'(draw(0, 256)) * 4096;
      desc.harq_in = chance(10) ? desc.harq_out + 64'h100 : user_model[user].base + 64'h80_0000;
      if (chance(5)) desc.harq_out = user_model[user].limit - 64'h10;
      check_job(desc, 1'b0, "random");
    end
    jobs = '0;

    // A refused frame uses up its configuration and counts as started, so a
    // job offered for it when it is refused, and one pushed later, are late.
    refusal_checks();

    // rate-matched length at and past the combining range, 66 Ncb or 61 Ncb with a prior
    load_code(4, 2, 7, 13, 4);
    commit_config(60, 2, 64, 2, 1600, 1);
    // An allocation that holds exactly 66 or 61 Ncb of this code cannot lie on the
    // 32-subcarrier grid, so these two jobs end at GRID, which is checked after E_RANGE and
    // CAPACITY and so shows that neither fired at the limit.
    desc = base_desc(tag++, 1, 0, 792);
    desc.first[0] = 0;
    desc.last[0] = 791;
    desc.modulation = 3;
    desc.code = 2;
    desc.num_cw = 1;
    desc.e_len = 66 * 192;
    check_reason(desc, INVALID_GRID, "E at 66 Ncb");
    desc = base_desc(tag++, 2, 792, 732);
    desc.first[0] = 792;
    desc.last[0] = 1523;
    desc.modulation = 3;
    desc.code = 2;
    desc.num_cw = 1;
    desc.new_data = 0;
    desc.e_len = 61 * 192;
    check_reason(desc, INVALID_GRID, "E at 61 Ncb with a prior");
    desc = base_desc(tag++, 3, 1524, 8);
    desc.modulation = 3;
    desc.code = 2;
    desc.num_cw = 1;
    desc.new_data = 0;
    desc.e_len = 61 * 192 + 8;
    check_reason(desc, INVALID_E_RANGE, "E past 61 Ncb with a prior");
    desc = base_desc(tag++, 4, 1532, 8);
    desc.modulation = 3;
    desc.code = 2;
    desc.num_cw = 1;
    desc.e_len = 66 * 192 + 8;
    check_reason(desc, INVALID_E_RANGE, "E past 66 Ncb");
    desc = base_desc(tag++, 5, 1540, 8);
    desc.modulation = 0;
    desc.code = 4;
    desc.num_cw = 1;
    desc.new_data = 0;
    desc.e_len = 61 * 91 + 1;
    check_reason(desc, INVALID_E_RANGE, "E one past 61 Ncb, odd Ncb");
    desc.tag   = tag++;
    desc.e_len = 61 * 91 - 1;
    check_reason(desc, INVALID_CAPACITY, "E one below 61 Ncb, odd Ncb");
    desc.tag = tag++;
    desc.new_data = 1;
    desc.e_len = 66 * 91 + 2;
    check_reason(desc, INVALID_E_RANGE, "E past 66 Ncb, odd Ncb");
    desc.tag = tag++;
    desc.modulation = 3;
    desc.e_len = 65536 - 8;
    desc.code = 0;
    check_reason(desc, INVALID_CAPACITY, "longest E on the largest code");
    jobs = '0;

    // queue full: jobs for a future frame wait and the seventeenth push is dropped
    write(REG_ERR_STATUS, '1);
    for (int index = 0; index < 17; index++) begin
      desc = base_desc(tag++, index % 16, 10 * index, 5);
      desc.frame_id = 90;
      push_desc(desc);
    end
    expect_read(REG_JOB_LEVEL, 32'd16, '1, "queue full");
    expect_read(REG_STATUS, 32'h1C, 32'h1C, "full and waiting");
    expect_read(REG_ERR_STATUS, 32'h4, 32'h4, "push into a full queue");

    // completion ring
    write(REG_ERR_STATUS, '1);
    expect_read(REG_COMPL_ENTRY, 32'h0, '1, "empty ring reads zero");
    write(REG_COMPL_POP, 1);
    expect_read(REG_ERR_STATUS, 32'h8, 32'h8, "pop of an empty ring");
    write(REG_COMPL_THRESH, 3);
    for (int index = 0; index < 2; index++) push_completion(make_completion(index));
    repeat (4) @(posedge clk);
    expect_read(REG_IRQ_STATUS, 32'h0, 32'h1, "below threshold");
    push_completion(make_completion(2));
    repeat (4) @(posedge clk);
    expect_read(REG_IRQ_STATUS, 32'h1, 32'h1, "threshold reached");
    if (!irq_completion) $fatal(1, "completion interrupt low");
    for (int index = 3; index < COMPL_RING_DEPTH; index++) push_completion(make_completion(index));
    expect_read(REG_COMPL_LEVEL, 32'd32, '1, "ring full");
    expect_read(REG_STATUS, 32'h20, 32'h20, "full status");
    compl_queue.push_back(make_completion(32));
    repeat (20) @(posedge clk);
    if (compl_ready || compl_queue.size() != 1) $fatal(1, "full ring accepted a completion");
    for (int index = 0; index <= COMPL_RING_DEPTH; index++) begin
      expect_completion(make_completion(index));
      write(REG_COMPL_POP, 1);
    end
    if (compl_queue.size() != 0) $fatal(1, "held completion never entered the ring");
    expect_read(REG_COMPL_LEVEL, 32'd0, '1, "ring empty");
    repeat (4) @(posedge clk);
    if (irq_completion) $fatal(1, "completion interrupt after the ring emptied");
    begin
      int decode_fail;
      int drops;
      int window;
      int axi;
      decode_fail = 0;
      drops = 0;
      window = 0;
      axi = 0;
      for (int index = 0; index <= COMPL_RING_DEPTH; index++) begin
        if (index % 16 == 5) begin
          decode_fail += index % 3;
          drops += index % 4;
          window += index % 2;
          axi += index % 3 + index % 5;
        end
      end
      expect_read(REG_USER_BASE + 5 * REG_USER_STRIDE + 24, 32'(decode_fail) | 32'(drops) << 16, '1,
                  "user error counters");
      expect_read(REG_USER_BASE + 5 * REG_USER_STRIDE + 28, 32'(window) | 32'(axi) << 16, '1,
                  "user error counters");
      write(REG_USER_BASE + 5 * REG_USER_STRIDE + 24, 0);
      expect_read(REG_USER_BASE + 5 * REG_USER_STRIDE + 24, 32'h0, '1, "counters cleared");
    end

    // per-user slot drops, accumulated like the error counters and saturating
    begin
      int slot_drops;
      logic [31:0] errors0;
      logic [31:0] errors1;
      completion_t record;
      slot_drops = 0;
      for (int index = 0; index <= COMPL_RING_DEPTH; index++) begin
        if (index % 16 == 5) slot_drops += (index * 9 + 1) % 256;
      end
      expect_read(REG_USER_SLOT_DROPS + 5 * 4, 32'(slot_drops), '1, "user slot drops");
      expect_read(REG_USER_SLOT_DROPS + 9 * 4, 32'(9 * 9 + 1 + 25 * 9 + 1), '1, "user slot drops");
      write(REG_USER_SLOT_DROPS + 9 * 4, 32'h0);
      expect_read(REG_USER_SLOT_DROPS + 9 * 4, 32'h0, '1, "slot drops cleared");
      read(REG_USER_BASE + 9 * REG_USER_STRIDE + 24, errors0);
      read(REG_USER_BASE + 9 * REG_USER_STRIDE + 28, errors1);
      record = '0;
      record.user = 4'd9;
      record.slot_drop_count = 8'd255;
      for (int index = 0; index < 258; index++) begin
        record.tag = 16'(index);
        push_completion(record);
        write(REG_COMPL_POP, 1);
        if (index == 255) begin
          expect_read(REG_USER_SLOT_DROPS + 9 * 4, 32'hFF00, '1, "slot drops at 256 x 255");
        end
        if (index == 256) begin
          expect_read(REG_USER_SLOT_DROPS + 9 * 4, 32'hFFFF, '1, "slot drops at 257 x 255");
        end
      end
      expect_read(REG_USER_SLOT_DROPS + 9 * 4, 32'hFFFF, '1, "slot drops saturate");
      expect_read(REG_USER_BASE + 9 * REG_USER_STRIDE + 24, errors0, '1,
                  "not in the error counters");
      expect_read(REG_USER_BASE + 9 * REG_USER_STRIDE + 28, errors1, '1,
                  "not in the error counters");
      expect_read(REG_USER_SLOT_DROPS + 5 * 4, 32'(slot_drops), '1, "other user unchanged");
      write(REG_USER_SLOT_DROPS + 9 * 4, 32'h0);
      expect_read(REG_USER_SLOT_DROPS + 9 * 4, 32'h0, '1, "slot drops cleared");
      expect_read(REG_USER_SLOT_DROPS + 5 * 4, 32'(slot_drops), '1, "other user not cleared");
      write(REG_USER_SLOT_DROPS + 5 * 4, 32'hFFFF_FFFF);
      expect_read(REG_USER_SLOT_DROPS + 5 * 4, 32'h0, '1, "any write clears");
      record.slot_drop_count = 8'd3;
      push_completion(record);
      write(REG_COMPL_POP, 1);
      expect_read(REG_USER_SLOT_DROPS + 9 * 4, 32'h3, '1, "counting again after the clear");
      expect_read(REG_COMPL_LEVEL, 32'd0, '1, "ring empty after the slot-drop completions");
    end

    // abort forwarding and miss
    write(REG_ERR_STATUS, '1);
    abort_pulses = 0;
    write(REG_JOB_ABORT, 32'h0001_7003);
    repeat (4) @(posedge clk);
    if (abort_pulses != 1 || abort_last_tag !== 16'h7003) $fatal(1, "abort not forwarded");
    expect_read(REG_ERR_STATUS, 32'h10, 32'h10, "abort miss");

    // reset in mid-traffic, with a queued job and a full ring
    fork
      begin
        desc = base_desc(tag++, 1, 10, 5);
        push_desc(desc);
      end
      begin
        repeat (30) @(posedge clk);
        reset_host(3);
      end
    join
    @(posedge clk);
    expect_read(REG_JOB_LEVEL, 32'h0, '1, "queue empty after reset");
    expect_read(REG_FRAME_ARMED, 32'h0, '1, "nothing armed after reset");
    expect_read(REG_CODE_STATUS, 32'h0, '1, "code table invalid after reset");
    expect_read(REG_ERR_STATUS, 32'h0, '1, "errors clear after reset");
    expect_read(REG_NOISE_FRAME, 32'h0, '1, "noise status clear after reset");
    expect_read(REG_USER_SLOT_DROPS + 9 * 4, 32'h0, '1, "slot drops clear after reset");
    expect_read(REG_NOISE_VAR, 32'h0, '1, "noise status clear after reset");

    $display("host: %0d register checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
