module tb_soft_protocol;
  import bnc_pkg::*;
  import bnc_detect_pkg::*;

  localparam int PASSES = 4;
  localparam int NB = 24;
  localparam int PASS_A1 = 0;
  localparam int PASS_B1 = 1;
  localparam int PASS_A2 = 2;
  localparam int PASS_A3 = 3;
  localparam int CW_A = 37;
  localparam int CW_B = 300;
  localparam int JOB_A = 3;
  localparam int JOB_B = 9;
  localparam int JOB_A2 = 4;
  localparam int SLOT_A = 2;
  localparam int SLOT_B = 15;
  localparam int SC_A = 100;
  localparam int SC_B = 1599;

  typedef enum int {
    CASE_NONE,
    CASE_UNPUBLISHED,
    CASE_FIRST_WRITE,
    CASE_GAP
  } case_e;

  // remapper and soft store
  `include "bnc_remap_harness.svh"

  // a second store driven by the testbench alone
  logic s_wr_valid = 1'b0;
  logic s_wr_ready;
  slot_t s_wr_slot = '0;
  sc_t s_wr_sc = '0;
  logic [LAYER_W-1:0] s_wr_layer = '0;
  logic s_wr_version = 1'b0;
  soft_value_t s_wr_data = '0;
  logic s_rd_valid = 1'b0;
  slot_t s_rd_slot = '0;
  sc_t s_rd_sc = '0;
  logic [NUM_LAYERS-1:0] s_rd_version = '0;
  soft_value_t [NUM_LAYERS-1:0] s_rd_data;

  bnc_soft_store u_direct (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_valid  (s_wr_valid),
      .o_wr_ready  (s_wr_ready),
      .i_wr_slot   (s_wr_slot),
      .i_wr_sc     (s_wr_sc),
      .i_wr_layer  (s_wr_layer),
      .i_wr_version(s_wr_version),
      .i_wr_data   (s_wr_data),
      .i_rd_valid  (s_rd_valid),
      .i_rd_slot   (s_rd_slot),
      .i_rd_sc     (s_rd_sc),
      .i_rd_version(s_rd_version),
      .o_rd_data   (s_rd_data)
  );

  // every unit registers i_rst_n once, so it enters and leaves reset a cycle after it
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  function automatic soft_value_t pattern(int slot, int sc, int layer, int version, int salt);
    return soft_value_t'(22'((slot * 7919 + sc * 131 + layer * 37 + version * 1009 + salt * 4099) & 22'h3FFFFF));
  endfunction

  // write in one cycle, read in the next, data SOFT_RD_LATENCY cycles after the read
  task automatic direct_write(int slot, int sc, int layer, int version, soft_value_t data);
    @(negedge clk);
    s_wr_valid = 1'b1;
    s_wr_slot = slot_t'(slot);
    s_wr_sc = sc_t'(sc);
    s_wr_layer = 2'(layer);
    s_wr_version = 1'(version);
    s_wr_data = data;
    #0;
    if (!s_wr_ready) $fatal(1, "store refused a write with no read");
  endtask

  task automatic direct_read(int slot, int sc, logic [NUM_LAYERS-1:0] version,
                             output soft_value_t [NUM_LAYERS-1:0] data);
    @(negedge clk);
    s_wr_valid = 1'b0;
    s_rd_valid = 1'b1;
    s_rd_slot = slot_t'(slot);
    s_rd_sc = sc_t'(sc);
    s_rd_version = version;
    @(negedge clk);
    s_rd_valid = 1'b0;
    repeat (SOFT_RD_LATENCY - 1) @(negedge clk);
    data = s_rd_data;
  endtask

  task automatic direct_checks();
    int points[4][2];
    soft_value_t [NUM_LAYERS-1:0] data;
    points = '{'{0, 0}, '{15, 1599}, '{7, 800}, '{15, 0}};
    for (int p = 0; p < 4; p++) begin
      for (int version = 0; version < 2; version++) begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          direct_write(points[p][0], points[p][1], layer, version, pattern(
                       points[p][0], points[p][1], layer, version, 0));
        end
      end
    end

    // a read in the cycle after a write returns it, with its own version per layer
    direct_write(7, 800, 2, 1, pattern(7, 800, 2, 1, 5));
    direct_read(7, 800, 4'b0100, data);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      soft_value_t want;
      want = layer == 2 ? pattern(7, 800, 2, 1, 5) : pattern(7, 800, layer, 0, 0);
      if (data[layer] !== want) $fatal(1, "store: read after write, layer %0d", layer);
    end
    for (int p = 0; p < 4; p++) begin
      for (int version = 0; version < 16; version++) begin
        direct_read(points[p][0], points[p][1], 4'(version), data);
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          int salt;
          salt = p == 2 && layer == 2 && version[2] ? 5 : 0;
          if (data[layer] !== pattern(points[p][0], points[p][1], layer, version[layer], salt))
            $fatal(
                1,
                "store: slot %0d subcarrier %0d layer %0d version %0d",
                points[p][0],
                points[p][1],
                layer,
                version[layer]
            );
        end
      end
    end

    // Writes offered in read cycles wait in the store's queue, which takes two. A read returns a
    // queued write from the cycle after its handshake, and the newer of two writes to one word.
    begin
      soft_value_t [NUM_LAYERS-1:0] seen[10];
      logic ready_seen[10];
      for (int step = 0; step < 10; step++) begin
        @(negedge clk);
        s_rd_valid = step inside {0, 1, 2, 4, 5};
        s_rd_slot = 4'd15;
        s_rd_sc = sc_t'(1599);
        s_rd_version = 4'b0000;
        s_wr_valid = step <= 4;
        s_wr_slot = 4'd15;
        s_wr_sc = sc_t'(1599);
        s_wr_layer = step == 1 ? 2'd1 : 2'd3;
        s_wr_version = 1'b0;
        s_wr_data = pattern(15, 1599, int'(s_wr_layer), 0, step == 0 ? 9 : step == 1 ? 10 : 11);
        #0;
        ready_seen[step] = s_wr_ready;
        seen[step] = s_rd_data;
      end
      @(negedge clk);
      s_wr_valid = 1'b0;
      s_rd_valid = 1'b0;
      if (ready_seen[0] !== 1'b1 || ready_seen[1] !== 1'b1 || ready_seen[2] !== 1'b0 ||
          ready_seen[3] !== 1'b0 || ready_seen[4] !== 1'b1)
        $fatal(1, "store: write ready %b %b %b %b %b, expected 1 1 0 0 1", ready_seen[0],
               ready_seen[1], ready_seen[2], ready_seen[3], ready_seen[4]);
      if (seen[4][3] !== pattern(15, 1599, 3, 0, 0) || seen[4][1] !== pattern(15, 1599, 1, 0, 0))
        $fatal(1, "store: a read returned a write of its own cycle");
      if (seen[5][3] !== pattern(15, 1599, 3, 0, 9) || seen[5][1] !== pattern(15, 1599, 1, 0, 0))
        $fatal(1, "store: a read in the cycle after a queued write");
      if (seen[6][3] !== pattern(15, 1599, 3, 0, 9) || seen[6][1] !== pattern(15, 1599, 1, 0, 10))
        $fatal(1, "store: a read with two writes queued");
      if (seen[8][3] !== pattern(15, 1599, 3, 0, 9) || seen[8][1] !== pattern(15, 1599, 1, 0, 10))
        $fatal(1, "store: a read in the cycle of the write that was held");
      if (seen[9][3] !== pattern(15, 1599, 3, 0, 11) || seen[9][1] !== pattern(15, 1599, 1, 0, 10))
        $fatal(1, "store: a read of the newer queued write");
    end
    direct_read(15, 1599, 4'b0000, data);
    if (data[3] !== pattern(15, 1599, 3, 0, 11) || data[1] !== pattern(15, 1599, 1, 0, 10))
      $fatal(1, "store: a queued write was lost");
    $display(
        "soft store: every layer and version at four addresses, read after write, queued writes");
  endtask

  task automatic check_ready(logic want, string when);
    if (s_wr_ready !== want || wr_ready !== want || ext_ready !== (want ? 2'b10 : 2'b00))
      $fatal(1, "%s: write ready %b and %b, extrinsic ready %b", when, s_wr_ready, wr_ready,
             ext_ready);
  endtask

  // Reset in mid-run. The write offered as i_rst_n rises must not be taken, and the one offered
  // in the next cycle, the first after the store leaves reset, must be.
  task automatic reset_checks();
    soft_value_t [NUM_LAYERS-1:0] data;
    @(negedge clk);
    rst_n = 1'b0;
    #0;
    check_ready(1'b1, "cycle in which i_rst_n falls");
    @(negedge clk);
    check_ready(1'b0, "first cycle of reset");
    @(negedge clk);
    rst_n = 1'b1;
    s_wr_valid = 1'b1;
    s_wr_slot = '0;
    s_wr_sc = '0;
    s_wr_layer = 2'd0;
    s_wr_version = 1'b0;
    s_wr_data = pattern(0, 0, 0, 0, 21);
    #0;
    check_ready(1'b0, "cycle in which i_rst_n rises");
    @(negedge clk);
    s_wr_layer = 2'd1;
    s_wr_data  = pattern(0, 0, 1, 0, 22);
    #0;
    check_ready(1'b1, "first cycle after reset");
    direct_read(0, 0, 4'b0000, data);
    if (data[0] !== pattern(0, 0, 0, 0, 0))
      $fatal(1, "store took a write offered before it left reset");
    if (data[1] !== pattern(0, 0, 1, 0, 22))
      $fatal(1, "store did not take the write offered in the first cycle after reset");
    if (data[2] !== pattern(0, 0, 2, 0, 0) || data[3] !== pattern(0, 0, 3, 0, 0))
      $fatal(1, "store changed a word across reset");
    $display("reset: ready low from the cycle after i_rst_n falls until the cycle after it rises,",
             " a write in the first cycle after reset taken");
  endtask

  logic [LIFT_MAX*APP_W-1:0] beats[PASSES][NB];
  soft_value_t expected[PASSES][NUM_LAYERS];
  string outdir;
  int cycle = 0;
  case_e test_case = CASE_NONE;
  int errors_before_gap;

  // engines: one queue of passes each, beats back to back
  int queue_pass[NUM_ENGINES][$];
  int queue_cw[NUM_ENGINES][$];
  int queue_job[NUM_ENGINES][$];
  int beat_index[NUM_ENGINES];

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      ext_valid[engine] = rst_n && queue_pass[engine].size() != 0;
      ext[engine] = '0;
      if (queue_pass[engine].size() != 0) begin
        ext[engine].cw = cw_t'(queue_cw[engine][0]);
        ext[engine].job = job_t'(queue_job[engine][0]);
        ext[engine].column = 6'(beat_index[engine]);
        ext[engine].last = beat_index[engine] == NB - 1;
        ext[engine].extrinsic = beats[queue_pass[engine][0]][beat_index[engine]];
      end
    end
  end

  always @(posedge clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (ext_valid[engine] && ext_ready[engine]) begin
        if (beat_index[engine] == NB - 1) begin
          beat_index[engine] <= 0;
          void'(queue_pass[engine].pop_front());
          void'(queue_cw[engine].pop_front());
          void'(queue_job[engine].pop_front());
        end else begin
          beat_index[engine] <= beat_index[engine] + 1;
        end
      end
    end
  end

  task automatic offer(int engine, int pass_index, int cw, int job);
    queue_pass[engine].push_back(pass_index);
    queue_cw[engine].push_back(cw);
    queue_job[engine].push_back(job);
  endtask

  // detector reads in the contract's order: owner map in cycle c, owner state
  // and version bit in c + 1, soft store in c + 2, data SOFT_RD_LATENCY later
  typedef struct packed {
    logic                  valid;
    logic [7:0]            id;
    cw_t                   cw;
    logic [NUM_LAYERS-1:0] owned;
    slot_t                 slot;
    sc_t                   sc;
    soft_state_e           state;
    logic                  version;
  } read_t;

  read_t issue;
  read_t lookup_r;
  read_t store_r;
  read_t [SOFT_RD_LATENCY-1:0] wait_r;
  read_t data_r;
  soft_value_t result[256][NUM_LAYERS];
  int result_state[256];
  int results = 0;

  function automatic read_t read_of(int id, int cw);
    read_t r;
    r = '0;
    r.valid = 1'b1;
    r.id = 8'(id);
    r.cw = cw_t'(cw);
    r.owned = cw == CW_A ? 4'b0111 : 4'b1111;
    r.slot = slot_t'(cw == CW_A ? SLOT_A : SLOT_B);
    r.sc = sc_t'(cw == CW_A ? SC_A : SC_B);
    return r;
  endfunction

  always @(posedge clk) begin
    lookup_r <= issue;
    store_r <= lookup_r;
    store_r.state <= cw_soft[lookup_r.cw].state;
    store_r.version <= cw_soft[lookup_r.cw].version;
    wait_r <= {wait_r[SOFT_RD_LATENCY-2:0], store_r};
  end

  assign data_r = wait_r[SOFT_RD_LATENCY-1];

  assign rd_valid = store_r.valid;
  assign rd_slot = store_r.slot;
  assign rd_sc = store_r.sc;
  assign rd_version = {NUM_LAYERS{store_r.version}};

  always @(posedge clk) begin
    if (data_r.valid) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        result[data_r.id][layer] <= data_r.owned[layer] && data_r.state == SOFT_PUBLISHED ?
            rd_data[layer] : '{
            variance: SOFT_VAR_ONE,
            im: '0,
            re: '0
        };
      end
      result_state[data_r.id] <= int'(data_r.state);
      results <= results + 1;
    end
  end

  // write and publish monitor, flips applied as the scheduler does
  int write_cycle[$];
  int write_layer[$];
  int write_version[$];
  soft_value_t write_data[$];
  int publish_cycle[$];
  publish_t publishes[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (wr_valid && wr_ready) begin
      write_cycle.push_back(cycle);
      write_layer.push_back(int'(wr_layer));
      write_version.push_back(int'(wr_version));
      write_data.push_back(wr_data);
    end
    if (publish_valid) begin
      publish_cycle.push_back(cycle);
      publishes.push_back(publish);
      if (publish.flipped)
        cw_soft[publish.cw] <= '{state: SOFT_PUBLISHED, version: publish.version};
    end
  end

  // the store takes a write while fewer than two wait, and one leaves in each cycle without a read
  int store_waiting = 0;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      store_waiting <= 0;
    end else begin
      store_waiting <= store_waiting + int'(wr_valid && wr_ready) -
          int'(store_waiting != 0 && !rd_valid);
    end
  end

  always @(negedge clk) begin
    if (unit_rst_n && wr_ready != (store_waiting < 2))
      $fatal(1, "store write ready %0d with %0d writes waiting", wr_ready, store_waiting);
  end

  // read triggers per case; a read's owner-map cycle has no port activity, so
  // a read is entered at the end of its owner-map cycle
  int first_write = -1;
  always_comb begin
    issue = '0;
    case (test_case)
      CASE_UNPUBLISHED: begin
        // R0 two cycles before the flip, R in the flip cycle
        if (wr_valid && wr_ready && write_cycle.size() == 2) issue = read_of(0, CW_A);
        if (publish_valid && publishes.size() == 0) issue = read_of(1, CW_A);
      end
      CASE_FIRST_WRITE: begin
        // R1 in the first write's cycle, R2 two cycles later, R3 at the flip
        if (wr_valid && wr_ready && write_cycle.size() == 3) issue = read_of(2, CW_B);
        if (write_cycle.size() >= 4 && cycle == write_cycle[3] + 2) issue = read_of(3, CW_B);
        if (publish_valid && publishes.size() == 1) issue = read_of(4, CW_B);
      end
      CASE_GAP: begin
        // R looks up A's owner in the cycle that the second pass flips
        if (write_cycle.size() == 67 && cycle == write_cycle[66] + 1) issue = read_of(5, CW_A);
      end
      default: ;
    endcase
  end

  function automatic int error_count();
    return $c32("Verilated::threadContextp()->errorCount()");
  endfunction

  task automatic expect_read(int id, int pass_index, int layers, string what);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      soft_value_t want;
      want = pass_index >= 0 && layer < layers ? expected[pass_index][layer] : '{
          variance: SOFT_VAR_ONE,
          im: '0,
          re: '0
      };
      if (result[id][layer] !== want)
        $fatal(
            1,
            "%s: read %0d layer %0d returned %h, expected %h",
            what,
            id,
            layer,
            result[id][layer],
            want
        );
    end
    $display("%s: read %0d returns %s", what, id,
             pass_index < 0 ? "zero prior" : "the published pass");
  endtask

  task automatic wait_publishes(int count);
    int start;
    start = cycle;
    while (publishes.size() < count) begin
      @(posedge clk);
      if (cycle - start > 5000) $fatal(1, "no publish report");
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic setup();
    int fd;
    fd = $fopen({outdir, "/passes.txt"}, "r");
    for (int index = 0; index < PASSES; index++) begin
      for (int column = 0; column < NB; column++) void'($fscanf(fd, "%h", beats[index][column]));
      for (int layer = 0; layer < NUM_LAYERS; layer++)
      void'($fscanf(fd, "%h", expected[index][layer]));
    end
    $fclose(fd);

    @(negedge clk);
    code_write = '{valid: 1'b1, word: 12'(512 * 5), data: 32'((128 << 16) | (24 << 8) | 4)};
    @(negedge clk);
    code_write = '{valid: 1'b1, word: 12'(512 * 5 + 2), data: 32'(0)};
    @(negedge clk);
    code_write = '{valid: 1'b1, word: 12'(512 * 5 + 3), data: 32'(0)};
    @(negedge clk);
    code_write = '0;

    jobs = '0;
    jobs[JOB_A] = '{
        valid: 1'b1,
        modulation: MOD_QPSK,
        layer_mask: 4'b0111,
        code: 3'd5,
        columns: 14'd3,
        ranges: '{default: '{first: sc_t'(SC_A), last: sc_t'(SC_A)}},
        default: '0
    };
    jobs[JOB_A2] = '{
        valid: 1'b1,
        modulation: MOD_QPSK,
        layer_mask: 4'b0111,
        code: 3'd5,
        columns: 14'd60,
        ranges: '{default: '{first: sc_t'(SC_A), last: sc_t'(SC_A + 19)}},
        default: '0
    };
    jobs[JOB_B] = '{
        valid: 1'b1,
        modulation: MOD_QPSK,
        layer_mask: 4'b1111,
        code: 3'd5,
        columns: 14'd4,
        ranges: '{default: '{first: sc_t'(SC_B), last: sc_t'(SC_B)}},
        default: '0
    };
    cw_soft = '0;
    start_valid = 2'b11;
    start_wr[0] = '{
        cw: cw_t'(CW_A),
        start: '{slot: slot_t'(SLOT_A), symbol: 4'd3, sc: sc_t'(SC_A), layer: 2'd0}
    };
    start_wr[1] = '{
        cw: cw_t'(CW_B),
        start: '{slot: slot_t'(SLOT_B), symbol: 4'd9, sc: sc_t'(SC_B), layer: 2'd0}
    };
    @(negedge clk);
    start_valid = '0;
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    code_write = '0;
    start_valid = '0;
    start_wr = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) beat_index[engine] = 0;
    // i_rst_n rises at a falling edge, and direct_checks offers its first write in the first
    // cycle after reset
    repeat (4) @(negedge clk);
    check_ready(1'b0, "reset");
    rst_n = 1'b1;
    #0;
    check_ready(1'b0, "cycle in which i_rst_n rises");
    direct_checks();
    reset_checks();
    setup();

    // version select: R reads A's published version in the flip cycle
    test_case = CASE_UNPUBLISHED;
    offer(0, PASS_A1, CW_A, JOB_A);
    wait_publishes(1);
    if (!publishes[0].flipped || publishes[0].version != 1'b1 || write_version[0] != 1)
      $fatal(1, "pass A1 did not publish version 1");
    if (publish_cycle[0] != write_cycle[2] + 2)
      $fatal(1, "A1 flip not two cycles after its last write");
    if (result_state[0] != int'(SOFT_NONE)) $fatal(1, "R0 did not look up state none");
    expect_read(0, -1, 0, "version select, R0 before the flip");
    expect_read(1, PASS_A1, 3, "version select, R after the flip");

    // flip timed from the last accepted write: R1 fills the store's queue and holds back the
    // fourth write
    test_case = CASE_FIRST_WRITE;
    offer(1, PASS_B1, CW_B, JOB_B);
    wait_publishes(2);
    if (write_cycle.size() != 7) $fatal(1, "B1 made %0d writes", write_cycle.size() - 3);
    first_write = write_cycle[3];
    for (int n = 0; n < 4; n++) begin
      int want;
      want = first_write + (n == 3 ? 4 : n);
      if (write_cycle[3+n] != want)
        $fatal(1, "B1 write %0d accepted in cycle %0d, expected %0d", n, write_cycle[3+n], want);
      if (write_data[3+n] !== expected[PASS_B1][write_layer[3+n]])
        $fatal(1, "B1 write %0d data", n);
    end
    if (publish_cycle[1] != first_write + 6)
      $fatal(1, "B1 flipped in cycle %0d, expected %0d", publish_cycle[1], first_write + 6);
    expect_read(2, -1, 0, "flip from the last write, R1");
    expect_read(3, -1, 0, "flip from the last write, R2");
    expect_read(4, PASS_B1, 4, "flip from the last write, R3 after the flip");

    // write gap: the next two passes of A back to back, which the scheduler
    // never grants, so the third pass writes within five cycles of a flip
    errors_before_gap = error_count();
    if (errors_before_gap != 0) $fatal(1, "%0d errors before the gap case", errors_before_gap);
    $c("Verilated::threadContextp()->errorLimit(1000);");
    test_case = CASE_GAP;
    offer(0, PASS_A2, CW_A, JOB_A2);
    repeat (2) @(posedge clk);
    offer(1, PASS_A3, CW_A, JOB_A);
    wait_publishes(4);
    if (write_version[7] != 0 || write_version[67] != 1) $fatal(1, "A2 and A3 versions");
    if (write_cycle[67] - publish_cycle[2] >= 5)
      $fatal(
          1, "A3 wrote %0d cycles after A2's flip, no short gap", write_cycle[67] - publish_cycle[2]
      );
    if (error_count() == 0) $fatal(1, "write gap assertion did not fire");
    $display(
        "write gap: A3's first write %0d cycles after A2's flip, the gap assertion fired %0d times",
        write_cycle[67] - publish_cycle[2], error_count());
    expect_read(5, PASS_A1, 3, "write gap, R looking up A in A2's flip cycle");
    begin
      int early;
      early = 0;
      for (int n = 67; n < 70; n++) if (write_cycle[n] - publish_cycle[2] < 5) early++;
      if (error_count() != early)
        $fatal(
            1, "%0d assertion failures, expected %0d, one per early A3 write", error_count(), early
        );
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * 200000);
    $fatal(1, "watchdog");
  end

endmodule
