module bnc_job_tracker #(
    parameter int unsigned LITE_ADDR_WIDTH = 16,
    parameter int unsigned LITE_DATA_WIDTH = 32,
    parameter int unsigned AXI_ADDR_WIDTH  = 40,
    parameter int unsigned AXI_ID_WIDTH    = 4
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_lite_awvalid,
    input logic                       i_lite_awready,
    input logic [LITE_ADDR_WIDTH-1:0] i_lite_awaddr,
    input logic [LITE_DATA_WIDTH-1:0] i_lite_wdata,
    input logic                       i_lite_arvalid,
    input logic                       i_lite_arready,
    input logic [LITE_ADDR_WIDTH-1:0] i_lite_araddr,
    input logic                       i_lite_rvalid,
    input logic                       i_lite_rready,
    input logic [LITE_DATA_WIDTH-1:0] i_lite_rdata,
    input logic [                1:0] i_lite_rresp,
    input logic                       i_mem_awvalid,
    input logic                       i_mem_awready,
    input logic [   AXI_ID_WIDTH-1:0] i_mem_awid,
    input logic [ AXI_ADDR_WIDTH-1:0] i_mem_awaddr,
    input logic [                7:0] i_mem_awlen,
    input logic [                3:0] i_ant_tready,
    input logic                       i_mem_bvalid,
    input logic                       i_mem_bready,
    input logic [   AXI_ID_WIDTH-1:0] i_mem_bid
);

  localparam logic [LITE_ADDR_WIDTH-1:0] JOB_DESC0 = 'h0200;
  localparam logic [LITE_ADDR_WIDTH-1:0] JOB_PUSH = 'h0240;
  localparam logic [LITE_ADDR_WIDTH-1:0] COMPL_ENTRY0 = 'h0300;
  localparam logic [LITE_ADDR_WIDTH-1:0] COMPL_POP = 'h0320;
  localparam logic [LITE_ADDR_WIDTH-1:0] JOB_ABORT = 'h004C;
  localparam logic [LITE_ADDR_WIDTH-1:0] CTRL = 'h0004;

  // cycles after a write that clears CTRL.ENABLE in which the antenna ready may still be high
  localparam int unsigned DISABLE_SLACK = 2;

  // an abort takes effect in the cycle after its write is taken
  localparam int unsigned ABORT_SLACK = 2;
  localparam logic [LITE_ADDR_WIDTH-1:0] WORD_MASK = ~LITE_ADDR_WIDTH'(3);
  localparam int unsigned TAG_WIDTH = 16;
  localparam int unsigned BEAT_BYTES = 16;

  typedef logic [AXI_ADDR_WIDTH-1:0] address_t;
  typedef struct {
    address_t low;
    address_t high;
  } span_t;

  // descriptor word 0 as the host port last wrote it
  logic            [LITE_DATA_WIDTH-1:0] desc_word0;

  // jobs pushed and completions taken, counted per TAG
  int unsigned                           pushed          [int unsigned];
  int unsigned                           completed       [int unsigned];
  int unsigned                           unnamed_pops;
  int unsigned                           dropped_pushes;

  // A completion counts once its record is read at the head of the ring, so a job is closed
  // from that read on, ahead of the pop.
  bit                                    head_known;
  logic            [      TAG_WIDTH-1:0] head_tag;
  logic            [LITE_ADDR_WIDTH-1:0] read_address;

  // buffers each TAG may write, and write bursts awaiting their response per ID
  span_t                                 buffers         [int unsigned]   [$];
  span_t                                 writes_open     [2**AXI_ID_WIDTH][$];
  longint unsigned                       cycle;
  int unsigned                           late_writes;

  // cycle of the last abort per TAG, and the cycle in which the pending write address was raised
  longint unsigned                       abort_cycle     [int unsigned];
  bit                                    aw_waiting;
  longint unsigned                       aw_raised;

  // CTRL.ENABLE as the host port last wrote it
  bit                                    enable;
  int unsigned                           disabled_cycles;

  function automatic bit overlaps(input span_t first, input span_t second);
    return first.low <= second.high && second.low <= first.high;
  endfunction

  function automatic bit job_open(input int unsigned tag);
    int unsigned done;
    if (!pushed.exists(tag)) return 0;
    done = completed.exists(tag) ? completed[tag] : 0;
    return pushed[tag] > done;
  endfunction

  // A write to a span counts against a closed job only when no open job names the span,
  // because a later job may reuse the buffers of an earlier one.
  function automatic bit owned_by_open_job(input span_t write);
    foreach (buffers[tag]) begin
      if (job_open(tag)) begin
        foreach (buffers[tag][index]) if (overlaps(buffers[tag][index], write)) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit hits_tag(input int unsigned tag, input span_t write);
    if (!buffers.exists(tag)) return 0;
    foreach (buffers[tag][index]) if (overlaps(buffers[tag][index], write)) return 1;
    return 0;
  endfunction

  function automatic int unsigned count_words(input string line);
    int unsigned words;
    bit          inside_word;
    words       = 0;
    inside_word = 0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") break;
      if (line[i] inside {" ", "\t", "\n", 8'd13}) begin
        inside_word = 0;
      end else if (!inside_word) begin
        inside_word = 1;
        words++;
      end
    end
    return words;
  endfunction

  // buffer lines: tag low high, hex, inclusive byte addresses
  task automatic load_buffers(input string path);
    int          file;
    int          line_number;
    int unsigned words;
    string       line;
    int unsigned tag;
    address_t    low;
    address_t    high;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%m: cannot open %s", path);
    line_number = 0;
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      words = count_words(line);
      if (words == 0) continue;
      if (words != 3 || $sscanf(
              line, "%h %h %h", tag, low, high
          ) != 3 || high < low || tag >= 2 ** TAG_WIDTH)
        $fatal(1, "%s:%0d: bad line '%s'", path, line_number, line);
      buffers[tag].push_back('{low: low, high: high});
    end
    $fclose(file);
  endtask

  task automatic set_dropped_pushes(input int unsigned count);
    dropped_pushes = count;
  endtask

  // Every push must have had exactly one completion by the end of the run. A pop whose head
  // was never read names no job and excuses none.
  function automatic int unsigned open_jobs();
    int unsigned open;
    int unsigned done;
    int unsigned owed;
    owed = 0;
    foreach (pushed[tag]) begin
      done = completed.exists(tag) ? completed[tag] : 0;
      if (pushed[tag] > done) begin
        $display("%m: tag %h pushed %0d times, completed %0d times", tag, pushed[tag], done);
        owed += pushed[tag] - done;
      end
    end
    open = owed > dropped_pushes ? owed - dropped_pushes : 0;
    return open;
  endfunction

  function automatic int unsigned push_count();
    int unsigned total;
    total = 0;
    foreach (pushed[tag]) total += pushed[tag];
    return total;
  endfunction

  initial begin
    unnamed_pops    = 0;
    dropped_pushes  = 0;
    late_writes     = 0;
    head_known      = 0;
    cycle           = 0;
    aw_waiting      = 0;
    aw_raised       = 0;
    enable          = 0;
    disabled_cycles = DISABLE_SLACK + 1;
  end

  always @(posedge i_clk) begin
    span_t write;
    cycle++;

    // Reset empties the job queue and the completion ring and answers no open burst again.
    if (!i_rst_n) begin
      pushed.delete();
      completed.delete();
      foreach (writes_open[id]) writes_open[id].delete();
      abort_cycle.delete();
      aw_waiting      = 0;
      enable          = 0;
      disabled_cycles = DISABLE_SLACK + 1;
      desc_word0      = '0;
      head_known      = 0;
      unnamed_pops    = 0;
    end else begin

      // antenna streams refused while the inputs are disabled
      if (!enable && disabled_cycles > DISABLE_SLACK && i_ant_tready != '0)
        $fatal(
            1, "%m: o_ant_tready %b at cycle %0d while CTRL.ENABLE is clear", i_ant_tready, cycle
        );
      if (!enable) disabled_cycles++;

      // host writes, address and data taken together
      if (i_lite_awvalid && i_lite_awready) begin
        if ((i_lite_awaddr & WORD_MASK) == CTRL) begin
          enable          = i_lite_wdata[0];
          disabled_cycles = 0;
        end
        if ((i_lite_awaddr & WORD_MASK) == JOB_DESC0) desc_word0 = i_lite_wdata;
        if ((i_lite_awaddr & WORD_MASK) == JOB_ABORT)
          abort_cycle[i_lite_wdata[TAG_WIDTH-1:0]] = cycle;
        if ((i_lite_awaddr & WORD_MASK) == JOB_PUSH) begin
          if (abort_cycle.exists(int'(desc_word0[TAG_WIDTH-1:0])))
            abort_cycle.delete(int'(desc_word0[TAG_WIDTH-1:0]));
          if (pushed.exists(int'(desc_word0[TAG_WIDTH-1:0]))) pushed[desc_word0[TAG_WIDTH-1:0]]++;
          else pushed[desc_word0[TAG_WIDTH-1:0]] = 1;
        end
        if ((i_lite_awaddr & WORD_MASK) == COMPL_POP) begin
          if (!head_known) unnamed_pops++;
          head_known = 0;
        end
      end

      // host reads of the head record
      if (i_lite_arvalid && i_lite_arready) read_address = i_lite_araddr & WORD_MASK;
      if (i_lite_rvalid && i_lite_rready && i_lite_rresp == 2'b00 && read_address == COMPL_ENTRY0 &&
          i_lite_rdata != '0) begin
        if (!head_known) begin
          head_tag = i_lite_rdata[TAG_WIDTH-1:0];
          if (!job_open(head_tag))
            $fatal(1, "%m: completion of tag %h, which has no push without a completion", head_tag);
          if (completed.exists(int'(head_tag))) completed[head_tag]++;
          else completed[head_tag] = 1;

          // the job's writes must all have their responses before its completion is visible
          foreach (writes_open[id]) begin
            foreach (writes_open[id][index]) begin
              if (hits_tag(head_tag, writes_open[id][index]))
                $fatal(
                    1,
                    "%m: completion of tag %h read while a write to its buffers at %h is open on ID %0d",
                    head_tag,
                    writes_open[id][index].low,
                    id
                );
            end
          end
        end
        head_known = 1;
      end

      // memory writes
      if (i_mem_awvalid && !aw_waiting) aw_raised = cycle;
      aw_waiting = i_mem_awvalid && !i_mem_awready;
      if (i_mem_awvalid && i_mem_awready) begin
        write.low  = i_mem_awaddr;
        write.high = i_mem_awaddr + address_t'((i_mem_awlen + 1) * BEAT_BYTES) - 1;
        writes_open[i_mem_awid].push_back(write);

        // no write of an aborted job starts after the abort
        foreach (abort_cycle[tag]) begin
          if (job_open(tag) && hits_tag(tag, write) && aw_raised > abort_cycle[tag] + ABORT_SLACK)
            $fatal(
                1,
                "%m: write burst at %h raised at cycle %0d, %0d cycles after the abort of tag %h",
                write.low,
                aw_raised,
                aw_raised - abort_cycle[tag],
                tag
            );
        end
        if (!owned_by_open_job(write)) begin
          foreach (buffers[tag]) begin
            if (pushed.exists(tag) && !job_open(tag) && hits_tag(tag, write))
              $fatal(
                  1,
                  "%m: write burst at %h issued at cycle %0d after the completion of tag %h was read",
                  write.low,
                  cycle,
                  tag
              );
          end
        end
      end
      if (i_mem_bvalid && i_mem_bready) begin
        if (writes_open[i_mem_bid].size() == 0)
          $fatal(1, "%m: write response on ID %0d without an open burst", i_mem_bid);
        void'(writes_open[i_mem_bid].pop_front());
      end
    end
  end

endmodule
