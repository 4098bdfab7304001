module tb_ldpc;
  import bnc_pkg::*;
  import bnc_decode_pkg::*;

  localparam int ENGINE = 0;
  localparam int MAX_PASSES = 128;
  localparam int MAX_COLUMNS = MAX_PASSES * BG_COLS_MAX;
  localparam int MAX_DATA_BEATS = MAX_PASSES * BG_COLS_MAX;
  localparam int MAX_WRITEBACK_BEATS = MAX_PASSES * BG_COLS_MAX * LIFT_MAX / 16;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int GROUP_CYCLES = 200_000;
  localparam int RESET_DELAY = 200;
  localparam int RESET_CYCLES = 5;
  localparam int ENTRY_WORDS = 'h200;
  localparam int CIRCULANT_WORD = 'h100;
  localparam logic [CRC_W-1:0] POLY_OTHER = 24'h5D6DCB;
  localparam real RATE_BUDGET = 1.1;

  // phases and abort modes, as gen.py numbers them
  localparam int PHASE_BASIC = 0;
  localparam int PHASE_THROUGHPUT = 1;
  localparam int PHASE_RANDOM = 2;
  localparam int PHASE_CRC = 3;
  localparam int PHASE_ABORT = 4;
  localparam int PHASE_DROP = 5;
  localparam int PHASE_RESET = 6;
  localparam int PHASE_AFTER_RESET = 7;
  localparam int ABORT_NONE = 0;
  localparam int ABORT_LOAD_BEAT = 1;
  localparam int ABORT_AFTER_LOAD = 2;
  localparam int ABORT_AFTER_REQUEST = 3;
  localparam int ABORT_AFTER_WRITEBACK = 4;
  localparam int ABORT_AFTER_EXTRINSIC = 5;
  localparam int ABORT_HELD_REQUEST = 6;
  localparam int ABORT_HELD_WRITEBACK = 7;
  localparam int ABORT_HELD_EXTRINSIC = 8;
  localparam int ABORT_FIRST_BEAT = 9;

  typedef struct {
    int phase;
    int entry;
    int cw;
    int job;
    int user;
    int publish;
    int rv;
    int e_len;
    int columns;
    int gap;
    int wait_before;
    int iterations;
    int crc_ok;
    int dropped;
    int expect_data;
    int expect_writeback;
    int expect_extrinsic;
    int harq_written;
    int abort_mode;
    int abort_parameter;
    int drop;
    int data_beats;
    int writeback_beats;
    logic [ADDR_W-1:0] out_addr;
    logic [ADDR_W-1:0] harq_out_addr;
    int column_base;
    int data_base;
    int writeback_base;
  } pass_t;

  typedef struct {
    bit started;
    bit loaded;
    bit lost;
    bit request;
    bit result;
    bit done;
    int data;
    int writeback;
    int extrinsic;
    int load_start;
    int load_end;
    int request_cycle;
    int result_cycle;
    int data_first;
    int data_last;
    int writeback_first;
    int writeback_last;
    int extrinsic_first;
    int extrinsic_last;
  } status_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  code_write_t code_write = '0;
  logic [CRC_W-1:0] crc_poly = CRC_POLY_RESET;
  logic load_valid = 1'b0;
  logic load_ready;
  load_beat_t load_beat = '0;
  logic result_valid;
  logic result_ready = 1'b0;
  decode_result_t result;
  logic done_valid;
  engine_done_t done;
  logic wr_req_valid;
  logic wr_req_ready = 1'b0;
  dma_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready = 1'b0;
  dma_wdata_t wr_data;
  logic extrinsic_valid;
  logic extrinsic_ready = 1'b0;
  extrinsic_beat_t extrinsic;
  logic writeback_valid;
  logic writeback_ready = 1'b0;
  writeback_beat_t writeback;
  logic abort_valid = 1'b0;
  job_t abort_job = '0;

  pass_t passes[MAX_PASSES];
  status_t status[MAX_PASSES];
  logic [LIFT_MAX*APP_W-1:0] columns_mem[MAX_COLUMNS];
  logic [LIFT_MAX*APP_W-1:0] extrinsic_mem[MAX_COLUMNS];
  logic [AXI_DATA_W-1:0] data_mem[MAX_DATA_BEATS];
  logic [AXI_DATA_W-1:0] writeback_mem[MAX_WRITEBACK_BEATS];
  int circulants[NUM_CODES];
  int pass_count = 0;
  bit [1:0] drop_contexts = '0;
  int cycle = 0;
  int data_pass = -1;
  int abort_cycle = -1;
  int abort_job_pending = 0;
  bit hold_request = 1'b0;
  bit hold_writeback = 1'b0;
  bit hold_extrinsic = 1'b0;
  bit abort_armed = 1'b0;
  bit released_hold = 1'b0;
  bit abort_previous = 1'b0;
  bit in_reset_check = 1'b0;
  int ready_percent = 100;
  int extrinsic_percent = -1;
  int load_gap_percent = 0;
  int checked_beats = 0;
  int checked_results = 0;
  bit [31:0] random_state = 32'h2545f491;
  string outdir;

  always #1 clk = ~clk;

  // The engine registers its reset once, so it is in reset from the cycle after rst_n falls to
  // the cycle after it rises.
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  bnc_ldpc_engine #(
      .ENGINE(ENGINE)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_code_write     (code_write),
      .i_crc_poly       (crc_poly),
      .i_load_valid     (load_valid),
      .o_load_ready     (load_ready),
      .i_load           (load_beat),
      .o_result_valid   (result_valid),
      .i_result_ready   (result_ready),
      .o_result         (result),
      .o_done_valid     (done_valid),
      .o_done           (done),
      .o_wr_req_valid   (wr_req_valid),
      .i_wr_req_ready   (wr_req_ready),
      .o_wr_req         (wr_req),
      .o_wr_data_valid  (wr_data_valid),
      .i_wr_data_ready  (wr_data_ready),
      .o_wr_data        (wr_data),
      .o_extrinsic_valid(extrinsic_valid),
      .i_extrinsic_ready(extrinsic_ready),
      .o_extrinsic      (extrinsic),
      .o_writeback_valid(writeback_valid),
      .i_writeback_ready(writeback_ready),
      .o_writeback      (writeback),
      .i_abort_valid    (abort_valid),
      .i_abort_job      (abort_job)
  );

  function automatic int next_random(int range);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return int'(random_state % 32'(range));
  endfunction

  function automatic decode_cmd_t command(int index);
    decode_cmd_t cmd;
    cmd = '0;
    cmd.cw = cw_t'(passes[index].cw);
    cmd.job = job_t'(passes[index].job);
    cmd.user = user_t'(passes[index].user);
    cmd.engine = 1'(ENGINE);
    cmd.code = CODE_W'(passes[index].entry);
    cmd.rv = 2'(passes[index].rv);
    cmd.e_len = E_W'(passes[index].e_len);
    cmd.bits = 4'd2;
    cmd.pass = 4'd1;
    cmd.harq_out_addr = passes[index].harq_out_addr;
    cmd.out_addr = passes[index].out_addr;
    cmd.publish = 1'(passes[index].publish);
    return cmd;
  endfunction

  function automatic int pass_of_cw(cw_t cw);
    int index;
    index = int'(cw) - 1;
    if (index < 0 || index >= pass_count) begin
      $fatal(1, "output for unknown codeword %0d", cw);
    end
    if (status[index].lost) begin
      $fatal(1, "output for pass %0d that reset removed", index);
    end
    return index;
  endfunction

  // stimulus files
  task automatic read_inputs();
    int fd;
    int count;
    int column_base;
    int data_base;
    int writeback_base;
    logic [11:0] word;
    logic [31:0] data;

    fd = $fopen({outdir, "/code_writes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open code_writes.txt");
    for (int entry = 0; entry < NUM_CODES; entry++) circulants[entry] = 0;
    @(negedge clk);
    while ($fscanf(
        fd, "%h %h\n", word, data
    ) == 2) begin
      code_write.valid = 1'b1;
      code_write.word  = word;
      code_write.data  = data;
      if (int'(word) % ENTRY_WORDS >= CIRCULANT_WORD) begin
        circulants[int'(word)/ENTRY_WORDS]++;
      end
      @(negedge clk);
    end
    code_write = '0;
    $fclose(fd);

    fd = $fopen({outdir, "/passes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open passes.txt");
    column_base = 0;
    data_base = 0;
    writeback_base = 0;
    forever begin
      pass_t record;
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %h\n",
          record.phase,
          record.entry,
          record.cw,
          record.job,
          record.user,
          record.publish,
          record.rv,
          record.e_len,
          record.columns,
          record.gap,
          record.wait_before,
          record.iterations,
          record.crc_ok,
          record.dropped,
          record.expect_data,
          record.expect_writeback,
          record.expect_extrinsic,
          record.harq_written,
          record.abort_mode,
          record.abort_parameter,
          record.drop,
          record.data_beats,
          record.writeback_beats,
          record.out_addr,
          record.harq_out_addr
      );
      if (count != 25) break;
      record.column_base = column_base;
      record.data_base = data_base;
      record.writeback_base = writeback_base;
      column_base += record.columns;
      data_base += record.data_beats;
      writeback_base += record.writeback_beats;
      passes[pass_count] = record;
      status[pass_count] = '{default: 0};
      pass_count++;
    end
    $fclose(fd);
    $readmemh({outdir, "/columns.hex"}, columns_mem);
    $readmemh({outdir, "/extrinsic.hex"}, extrinsic_mem);
    $readmemh({outdir, "/data.hex"}, data_mem);
    $readmemh({outdir, "/writeback.hex"}, writeback_mem);
    $display("read %0d passes", pass_count);
  endtask

  // load driver; with first_now the first beat is already on the port
  task automatic load_pass(int index, bit first_now);
    decode_cmd_t cmd;
    cmd = command(index);
    status[index].started = 1'b1;
    // the engine takes the abort a cycle late, so this one meets the first beat
    if (passes[index].abort_mode == ABORT_FIRST_BEAT) begin
      @(posedge clk);
      abort_job_pending = passes[index].job;
      abort_cycle = cycle + 1;
      @(negedge clk);
    end
    for (int column = 0; column < passes[index].columns; column++) begin
      if (!(first_now && column == 0)) begin
        while (load_gap_percent != 0 && next_random(
            100
        ) < load_gap_percent) begin
          @(negedge clk);
          load_valid = 1'b0;
        end
        @(negedge clk);
      end
      load_valid = 1'b1;
      load_beat.cmd = cmd;
      load_beat.drop = 1'(passes[index].drop);
      load_beat.first = column == 0;
      load_beat.last = column == passes[index].columns - 1;
      load_beat.column = COL_W'(column);
      load_beat.app = columns_mem[passes[index].column_base+column];
      do @(posedge clk); while (!(unit_rst_n && load_ready));
    end
    @(negedge clk);
    load_valid = 1'b0;
  endtask

  task automatic wait_idle(int cycles);
    int start;
    bit busy;
    start = cycle;
    do begin
      @(negedge clk);
      busy = 1'b0;
      for (int index = 0; index < pass_count; index++) begin
        if (status[index].started && !status[index].lost && !status[index].done) busy = 1'b1;
      end
      if (cycle - start > cycles) begin
        for (int index = 0; index < pass_count; index++) begin
          if (status[index].started && !status[index].lost && !status[index].done)
            $display(
                "open pass %0d: loaded %0d request %0d data %0d write-back %0d extrinsic %0d result %0d",
                index,
                status[index].loaded,
                status[index].request,
                status[index].data,
                status[index].writeback,
                status[index].extrinsic,
                status[index].result
            );
        end
        $fatal(1, "passes still open after %0d cycles", cycles);
      end
    end while (busy);
  endtask

  // output readiness
  always @(negedge clk) begin
    wr_req_ready <= !hold_request && !in_reset_check && next_random(100) < ready_percent;
    wr_data_ready <= !in_reset_check && next_random(100) < ready_percent;
    writeback_ready <= !hold_writeback && !in_reset_check && next_random(100) < ready_percent;
    extrinsic_ready <= !hold_extrinsic && !in_reset_check &&
        next_random(100) < (extrinsic_percent < 0 ? ready_percent : extrinsic_percent);
    result_ready <= !in_reset_check && next_random(100) < ready_percent;
    abort_valid <= cycle == abort_cycle;
    abort_job <= job_t'(abort_job_pending);
    // a held request or beat sees ready in the cycle after the abort, so one
    // that is not withdrawn then is taken and caught
    if (released_hold) begin
      wr_req_ready <= 1'b1;
      writeback_ready <= 1'b1;
      extrinsic_ready <= 1'b1;
      released_hold = 1'b0;
    end
  end

  task automatic schedule_abort(int index, int delay);
    abort_armed = 1'b0;
    abort_cycle = cycle + delay;
    abort_job_pending = passes[index].job;
  endtask

  // monitors and checks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    abort_previous <= abort_valid;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);

    if (abort_valid) begin
      released_hold  = hold_request || hold_writeback || hold_extrinsic;
      hold_request   = 1'b0;
      hold_writeback = 1'b0;
      hold_extrinsic = 1'b0;
    end

    if (!unit_rst_n) begin
      if (load_ready || result_valid || done_valid || wr_req_valid || wr_data_valid || extrinsic_valid ||
          writeback_valid) begin
        $fatal(1, "handshake signal high in reset");
      end
    end else begin
      // load beats, for the abort triggers
      if (load_valid && load_ready) begin
        int index;
        index = int'(load_beat.cmd.cw) - 1;
        if (load_beat.first) status[index].load_start = cycle;
        if (load_beat.first && passes[index].abort_mode == ABORT_FIRST_BEAT && !abort_previous)
          $fatal(1, "pass %0d: first beat not one cycle after its abort", index);
        if (passes[index].abort_mode == ABORT_LOAD_BEAT && int'(load_beat.column) == passes[index].abort_parameter)
          schedule_abort(index, 1);
        if (load_beat.last) begin
          status[index].loaded   = 1'b1;
          status[index].load_end = cycle;
          if (passes[index].abort_mode == ABORT_AFTER_LOAD)
            schedule_abort(index, passes[index].abort_parameter);
        end
      end

      if (wr_req_valid) begin
        int index;
        index = -1;
        for (int candidate = 0; candidate < pass_count; candidate++) begin
          if (passes[candidate].out_addr == wr_req.addr) index = candidate;
        end
        if (index < 0) $fatal(1, "write request to unknown address %h", wr_req.addr);
        if (status[index].lost) $fatal(1, "write request from pass %0d that reset removed", index);
        if (status[index].request_cycle == 0) status[index].request_cycle = cycle;
        if (passes[index].abort_mode == ABORT_HELD_REQUEST && abort_armed) schedule_abort(index, 1);
        if (wr_req_ready) begin
          if (passes[index].expect_data == 0)
            $fatal(1, "pass %0d: unexpected data write request", index);
          if (status[index].request) $fatal(1, "pass %0d: second data write request", index);
          if (int'(wr_req.beats) != passes[index].data_beats || wr_req.user != user_t'(passes[index].user) ||
              wr_req.job != job_t'(passes[index].job)) begin
            $fatal(1, "pass %0d: write request fields %0d %0d %0d", index, wr_req.beats,
                   wr_req.user, wr_req.job);
          end
          if (data_pass >= 0 && status[data_pass].data != passes[data_pass].data_beats)
            $fatal(1, "pass %0d: request before the previous data finished", index);
          status[index].request = 1'b1;
          data_pass = index;
          if (passes[index].abort_mode == ABORT_AFTER_REQUEST) schedule_abort(index, 1);
        end
      end

      if (wr_data_valid && wr_data_ready) begin
        int index;
        int beat;
        index = data_pass;
        if (index < 0 || !status[index].request) $fatal(1, "data beat without a request");
        beat = status[index].data;
        if (beat >= passes[index].data_beats) $fatal(1, "pass %0d: too many data beats", index);
        if (wr_data.data !== data_mem[passes[index].data_base+beat])
          $fatal(
              1,
              "pass %0d: data beat %0d is %h, expected %h",
              index,
              beat,
              wr_data.data,
              data_mem[passes[index].data_base+beat]
          );
        if (wr_data.last != (beat == passes[index].data_beats - 1))
          $fatal(1, "pass %0d: data last flag on beat %0d", index, beat);
        if (beat == 0) status[index].data_first = cycle;
        status[index].data_last = cycle;
        status[index].data++;
        checked_beats++;
      end

      if (writeback_valid && abort_armed) begin
        if (passes[pass_of_cw(writeback.cmd.cw)].abort_mode == ABORT_HELD_WRITEBACK)
          schedule_abort(pass_of_cw(writeback.cmd.cw), 1);
      end
      if (extrinsic_valid && abort_armed) begin
        if (passes[pass_of_cw(extrinsic.cw)].abort_mode == ABORT_HELD_EXTRINSIC)
          schedule_abort(pass_of_cw(extrinsic.cw), 1);
      end

      if (writeback_valid && writeback_ready) begin
        int index;
        int beat;
        index = pass_of_cw(writeback.cmd.cw);
        beat  = status[index].writeback;
        if (passes[index].expect_writeback == 0)
          $fatal(1, "pass %0d: unexpected write-back", index);
        if (status[index].data != passes[index].data_beats)
          $fatal(1, "pass %0d: write-back before data", index);
        if (beat >= passes[index].writeback_beats)
          $fatal(1, "pass %0d: too many write-back beats", index);
        if (writeback.cmd != command(index))
          $fatal(1, "pass %0d: write-back command differs", index);
        if (writeback.data !== writeback_mem[passes[index].writeback_base+beat])
          $fatal(
              1,
              "pass %0d: write-back beat %0d is %h, expected %h",
              index,
              beat,
              writeback.data,
              writeback_mem[passes[index].writeback_base+beat]
          );
        if (writeback.last != (beat == passes[index].writeback_beats - 1))
          $fatal(1, "pass %0d: write-back last flag on beat %0d", index, beat);
        if (beat == 0 && passes[index].abort_mode == ABORT_AFTER_WRITEBACK)
          schedule_abort(index, 1);
        if (beat == 0) status[index].writeback_first = cycle;
        status[index].writeback_last = cycle;
        status[index].writeback++;
        checked_beats++;
      end

      if (extrinsic_valid && extrinsic_ready) begin
        int index;
        int beat;
        index = pass_of_cw(extrinsic.cw);
        beat  = status[index].extrinsic;
        if (passes[index].expect_extrinsic == 0)
          $fatal(1, "pass %0d: unexpected extrinsic beat", index);
        if (status[index].data != passes[index].data_beats ||
            status[index].writeback != (passes[index].expect_writeback != 0 ? passes[index].writeback_beats : 0))
          $fatal(1, "pass %0d: extrinsic values before data or write-back", index);
        if (beat >= passes[index].columns) $fatal(1, "pass %0d: too many extrinsic beats", index);
        if (int'(extrinsic.column) != beat || extrinsic.last != (beat == passes[index].columns - 1))
          $fatal(
              1,
              "pass %0d: extrinsic column %0d last %0d at beat %0d",
              index,
              extrinsic.column,
              extrinsic.last,
              beat
          );
        if (extrinsic.extrinsic !== extrinsic_mem[passes[index].column_base+beat])
          $fatal(
              1,
              "pass %0d: extrinsic column %0d is %h, expected %h",
              index,
              beat,
              extrinsic.extrinsic,
              extrinsic_mem[passes[index].column_base+beat]
          );
        if (beat == 0) status[index].extrinsic_first = cycle;
        status[index].extrinsic_last = cycle;
        if (beat == 0 && passes[index].abort_mode == ABORT_AFTER_EXTRINSIC)
          schedule_abort(index, 1);
        status[index].extrinsic++;
        checked_beats++;
      end

      if (result_valid && result_ready) begin
        int index;
        index = pass_of_cw(result.cw);
        if (status[index].result) $fatal(1, "pass %0d: second result", index);
        if (result.job != job_t'(passes[index].job) || result.engine != 1'(ENGINE) ||
            result.crc_ok != 1'(passes[index].crc_ok) || int'(result.iterations) != passes[index].iterations ||
            result.dropped != 1'(passes[index].dropped) || result.harq_written != 1'(passes[index].harq_written) ||
            result.extrinsic_sent != 1'(passes[index].expect_extrinsic)) begin
          $fatal(
              1,
              "pass %0d: result crc_ok %0d iterations %0d dropped %0d harq %0d extrinsic %0d, expected %0d %0d %0d %0d %0d",
              index, result.crc_ok, result.iterations, result.dropped, result.harq_written,
              result.extrinsic_sent, passes[index].crc_ok, passes[index].iterations,
              passes[index].dropped, passes[index].harq_written, passes[index].expect_extrinsic);
        end
        if (status[index].request != 1'(passes[index].expect_data) ||
            status[index].data != (passes[index].expect_data != 0 ? passes[index].data_beats : 0) ||
            status[index].writeback != (passes[index].expect_writeback != 0 ? passes[index].writeback_beats : 0) ||
            status[index].extrinsic != (passes[index].expect_extrinsic != 0 ? passes[index].columns : 0)) begin
          $fatal(
              1,
              "pass %0d: result before its outputs (request %0d data %0d write-back %0d extrinsic %0d)",
              index, status[index].request, status[index].data, status[index].writeback,
              status[index].extrinsic);
        end
        status[index].result = 1'b1;
        status[index].result_cycle = cycle;
        checked_results++;
      end

      // decoding context a dropped pass was given
      if (u_dut.u_core.u_issue.start) begin
        int index;
        index = pass_of_cw(u_dut.bank_cmd_r[u_dut.ready_bank].cw);
        if (passes[index].drop != 0) drop_contexts[u_dut.u_core.u_issue.start_context] = 1'b1;
      end

      if (done_valid) begin
        int index;
        index = pass_of_cw(done.cw);
        if (!status[index].result || status[index].done)
          $fatal(1, "pass %0d: done out of order", index);
        if (done.job != job_t'(passes[index].job) || done.engine != 1'(ENGINE))
          $fatal(1, "pass %0d: done fields", index);
        status[index].done = 1'b1;
      end
    end
  end

  task automatic run_phase(int phase, bit after_reset);
    bit first;
    first = after_reset;
    for (int index = 0; index < pass_count; index++) begin
      if (passes[index].phase != phase) continue;
      if (passes[index].wait_before != 0) wait_idle(GROUP_CYCLES);
      case (passes[index].abort_mode)
        ABORT_LOAD_BEAT, ABORT_AFTER_LOAD: hold_request = 1'b1;
        ABORT_HELD_REQUEST: begin
          hold_request = 1'b1;
          abort_armed  = 1'b1;
        end
        ABORT_HELD_WRITEBACK: begin
          hold_writeback = 1'b1;
          abort_armed = 1'b1;
        end
        ABORT_HELD_EXTRINSIC: begin
          hold_extrinsic = 1'b1;
          abort_armed = 1'b1;
        end
        default: ;
      endcase
      if (!first) repeat (passes[index].gap) @(negedge clk);
      load_pass(index, first);
      first = 1'b0;
    end
  endtask

  task automatic report_basic();
    for (int index = 0; index < pass_count; index++) begin
      if (passes[index].phase != PHASE_BASIC) continue;
      $display(
          "pass %0d code entry %0d: %0d iterations, %0d circulants, write request %0d cycles after the last load beat",
          index, passes[index].entry, passes[index].iterations, circulants[passes[index].entry],
          status[index].request_cycle - status[index].load_end);
      $display("  %0d data beats in %0d cycles, %0d write-back beats in %0d cycles",
               passes[index].data_beats, status[index].data_last - status[index].data_first + 1,
               status[index].writeback,
               status[index].writeback_last - status[index].writeback_first + 1);
    end
  endtask

  task automatic report_rate();
    int  first_index;
    int  last_index;
    int  work_all;
    int  work_steady;
    int  first_result;
    int  last_result;
    int  start;
    real overall;
    real sustained;
    first_index = -1;
    work_all = 0;
    work_steady = 0;
    for (int index = 0; index < pass_count; index++) begin
      if (passes[index].phase != PHASE_THROUGHPUT) continue;
      if (first_index < 0) first_index = index;
      last_index = index;
      work_all += passes[index].iterations * circulants[passes[index].entry];
    end
    start = status[first_index].load_start;
    first_result = status[first_index+1].result_cycle;
    last_result = status[last_index].result_cycle;
    for (int index = first_index + 2; index <= last_index; index++) begin
      work_steady += passes[index].iterations * circulants[passes[index].entry];
    end
    begin
      int longest;
      int hold;
      longest = 0;
      hold = 0;
      for (int index = first_index; index <= last_index; index++) begin
        if (status[index].extrinsic_last - status[index].extrinsic_first + 1 > longest)
          longest = status[index].extrinsic_last - status[index].extrinsic_first + 1;
        if (status[index].result_cycle - status[index].request_cycle > hold)
          hold = status[index].result_cycle - status[index].request_cycle;
      end
      $display("target code drain with extrinsic ready %0d%%: longest extrinsic stream %0d cycles, longest data request to result %0d cycles",
               extrinsic_percent, longest, hold);
    end
    overall   = real'(last_result - start) / real'(work_all);
    sustained = real'(last_result - first_result) / real'(work_steady);
    $display(
        "cycles per circulant, target code: %0.3f sustained, %0.3f including fill and drain (budget %0.2f)",
        sustained, overall, RATE_BUDGET);
    if (sustained > RATE_BUDGET)
      $fatal(1, "sustained rate %0.3f cycles per circulant misses the budget", sustained);
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    read_inputs();

    ready_percent = 100;
    run_phase(PHASE_BASIC, 1'b0);
    wait_idle(GROUP_CYCLES);
    report_basic();

    extrinsic_percent = 50;
    run_phase(PHASE_THROUGHPUT, 1'b0);
    wait_idle(GROUP_CYCLES);
    report_rate();
    extrinsic_percent = -1;

    ready_percent = 70;
    load_gap_percent = 20;
    run_phase(PHASE_RANDOM, 1'b0);
    wait_idle(GROUP_CYCLES);

    ready_percent = 85;
    load_gap_percent = 0;
    crc_poly = POLY_OTHER;
    run_phase(PHASE_CRC, 1'b0);
    wait_idle(GROUP_CYCLES);
    crc_poly = CRC_POLY_RESET;

    ready_percent = 80;
    run_phase(PHASE_ABORT, 1'b0);
    wait_idle(GROUP_CYCLES);
    if (abort_cycle > cycle) $fatal(1, "abort never issued");

    ready_percent = 80;
    run_phase(PHASE_DROP, 1'b0);
    wait_idle(GROUP_CYCLES);
    if (drop_contexts != 2'b11)
      $fatal(1, "dropped loads reached decoding contexts %b, both expected", drop_contexts);

    // reset with three passes in the engine and every output held
    in_reset_check = 1'b1;
    run_phase(PHASE_RESET, 1'b0);
    repeat (RESET_DELAY) @(negedge clk);
    rst_n = 1'b0;

    // the engine still runs in the first cycle of rst_n low
    @(negedge clk);
    for (int index = 0; index < pass_count; index++) begin
      if (passes[index].phase == PHASE_RESET) begin
        if (status[index].request || status[index].result)
          $fatal(1, "pass %0d finished before reset", index);
        status[index].lost = 1'b1;
      end
    end
    for (int index = 0; index < pass_count; index++) begin
      if (passes[index].phase == PHASE_AFTER_RESET) begin
        load_valid = 1'b1;
        load_beat.cmd = command(index);
        load_beat.drop = 1'b0;
        load_beat.first = 1'b1;
        load_beat.last = 1'b0;
        load_beat.column = '0;
        load_beat.app = columns_mem[passes[index].column_base];
        break;
      end
    end
    repeat (RESET_CYCLES - 1) @(negedge clk);
    rst_n = 1'b1;
    in_reset_check = 1'b0;
    @(negedge clk);
    if (!load_ready) $fatal(1, "load not ready in the first cycle after reset");
    run_phase(PHASE_AFTER_RESET, 1'b1);
    wait_idle(GROUP_CYCLES);

    for (int index = 0; index < pass_count; index++) begin
      if (!status[index].lost && !status[index].done) $fatal(1, "pass %0d never finished", index);
    end
    $display("checked %0d results and %0d output beats in %0d cycles", checked_results,
             checked_beats, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
