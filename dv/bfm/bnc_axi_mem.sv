module bnc_axi_mem #(
    parameter int unsigned SEED       = 1,
    parameter int unsigned ADDR_WIDTH = 40,
    parameter int unsigned DATA_WIDTH = 128,
    parameter int unsigned ID_WIDTH   = 4,
    parameter int unsigned MAX_WRITES = 8,
    parameter int unsigned MAX_READS  = 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_awvalid,
    output logic                    o_awready,
    input  logic [    ID_WIDTH-1:0] i_awid,
    input  logic [  ADDR_WIDTH-1:0] i_awaddr,
    input  logic [             7:0] i_awlen,
    input  logic [             2:0] i_awsize,
    input  logic [             1:0] i_awburst,
    input  logic [             3:0] i_awcache,
    input  logic [             2:0] i_awprot,
    input  logic                    i_wvalid,
    output logic                    o_wready,
    input  logic [  DATA_WIDTH-1:0] i_wdata,
    input  logic [DATA_WIDTH/8-1:0] i_wstrb,
    input  logic                    i_wlast,
    output logic                    o_bvalid,
    input  logic                    i_bready,
    output logic [    ID_WIDTH-1:0] o_bid,
    output logic [             1:0] o_bresp,
    input  logic                    i_arvalid,
    output logic                    o_arready,
    input  logic [    ID_WIDTH-1:0] i_arid,
    input  logic [  ADDR_WIDTH-1:0] i_araddr,
    input  logic [             7:0] i_arlen,
    input  logic [             2:0] i_arsize,
    input  logic [             1:0] i_arburst,
    input  logic [             3:0] i_arcache,
    input  logic [             2:0] i_arprot,
    output logic                    o_rvalid,
    input  logic                    i_rready,
    output logic [    ID_WIDTH-1:0] o_rid,
    output logic [  DATA_WIDTH-1:0] o_rdata,
    output logic [             1:0] o_rresp,
    output logic                    o_rlast
);

  localparam int unsigned STRB_WIDTH = DATA_WIDTH / 8;
  localparam int unsigned WORD_SHIFT = $clog2(STRB_WIDTH);
  localparam int unsigned INDEX_WIDTH = ADDR_WIDTH - WORD_SHIFT;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned TAG_WIDTH = 32;
  localparam int unsigned BEAT_WIDTH = 8;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned REPORT_LIMIT = 16;
  localparam byte CARRIAGE_RETURN = 8'd13;

  typedef logic [ADDR_WIDTH-1:0] addr_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;
  typedef logic [DATA_WIDTH-1:0] data_t;
  typedef logic [STRB_WIDTH-1:0] strb_t;
  typedef logic [ID_WIDTH-1:0] id_t;
  typedef logic [TAG_WIDTH-1:0] tag_t;
  typedef logic [TAG_WIDTH+BEAT_WIDTH-1:0] beat_key_t;
  typedef string token_queue_t[$];

  typedef struct packed {
    tag_t        tag;
    id_t         id;
    addr_t       addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [8:0]  beat;
    logic        error;
    logic [63:0] due;
  } burst_t;

  typedef struct packed {
    index_t index;
    data_t  data;
    strb_t  strb;
  } staged_beat_t;

  typedef struct packed {
    data_t      data;
    logic [1:0] resp;
  } read_beat_t;

  typedef struct packed {
    addr_t lo;
    addr_t hi;
    logic  on_read;
    logic  on_write;
  } error_range_t;

  typedef struct packed {
    id_t         id;
    addr_t       addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  resp;
    logic        completed;
    logic        dropped;
    logic [63:0] aw_cycle;
    logic [63:0] last_w_cycle;
    logic [63:0] b_cycle;
  } write_record_t;

  // storage
  data_t                  memory               [   index_t];
  bit                     written              [   index_t];
  staged_beat_t           staged_beats         [beat_key_t];
  read_beat_t             read_beats           [beat_key_t];
  error_range_t           error_ranges         [         $];

  // transactions in flight
  burst_t                 write_data_queue     [         $];
  burst_t                 write_response_queue [         $];
  burst_t                 read_queue           [         $];
  write_record_t          write_log            [         $];
  tag_t                   read_tag_next;
  bit                     b_active;
  tag_t                   b_tag;
  bit                     r_active;
  tag_t                   r_tag;
  int unsigned            r_gap_left;

  // settings
  logic            [63:0] random_state;
  int unsigned            aw_ready_percent;
  int unsigned            w_ready_percent;
  int unsigned            ar_ready_percent;
  int unsigned            b_delay_min;
  int unsigned            b_delay_max;
  int unsigned            r_delay_min;
  int unsigned            r_delay_max;
  int unsigned            r_gap_max;
  bit                     interleave;
  bit                     fatal_on_violation;
  longint unsigned        b_hold_until;

  // counters
  longint unsigned        cycle;
  int unsigned            aw_count;
  int unsigned            w_beat_count;
  int unsigned            b_count;
  int unsigned            b_error_count;
  int unsigned            ar_count;
  int unsigned            r_beat_count;
  int unsigned            r_count;
  int unsigned            r_error_count;
  int unsigned            unwritten_read_count;
  int unsigned            max_writes_seen;
  int unsigned            max_reads_seen;
  int unsigned            violation_counts     [string];

  // checker view of the burst that owns the next W beat
  logic            [ 8:0] w_beat_r;
  logic            [ 7:0] w_len_r;

  logic                   awready_r;
  logic                   wready_r;
  logic                   arready_r;
  logic                   bvalid_r;
  logic                   rvalid_r;

  // Every handshake signal drops with reset in the same cycle.
  assign o_awready = awready_r && i_rst_n;
  assign o_wready  = wready_r && i_rst_n;
  assign o_arready = arready_r && i_rst_n;
  assign o_bvalid  = bvalid_r && i_rst_n;
  assign o_rvalid  = rvalid_r && i_rst_n;

  // random source
  function automatic void reseed(input int unsigned seed);
    random_state = {32'h3c6e_f372, seed} ^ 64'ha54f_f53a_5f1d_36f1;
    if (random_state == '0) random_state = 64'h1;
  endfunction

  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[63:32];
  endfunction

  function automatic int unsigned draw_range(input int unsigned low, input int unsigned high);
    return high <= low ? low : low + next_random() % (high - low + 1);
  endfunction

  function automatic bit draw_percent(input int unsigned percent);
    return next_random() % 100 < percent;
  endfunction

  // settings
  task automatic set_backpressure(input int unsigned aw_percent, input int unsigned w_percent,
                                  input int unsigned ar_percent);
    aw_ready_percent = aw_percent;
    w_ready_percent  = w_percent;
    ar_ready_percent = ar_percent;
  endtask

  task automatic set_latency(input int unsigned b_min, input int unsigned b_max,
                             input int unsigned r_min, input int unsigned r_max,
                             input int unsigned gap_max);
    b_delay_min = b_min;
    b_delay_max = b_max;
    r_delay_min = r_min;
    r_delay_max = r_max;
    r_gap_max   = gap_max;
  endtask

  // No write response is chosen for the given number of cycles from now. The bursts stay open
  // and keep their own latency after it.
  task automatic hold_responses(input longint unsigned cycles);
    b_hold_until = cycle + cycles;
  endtask

  task automatic set_interleave(input bit enable);
    interleave = enable;
  endtask

  task automatic set_fatal(input bit enable);
    fatal_on_violation = enable;
  endtask

  // address arithmetic
  function automatic addr_t beat_address(input addr_t start, input logic [2:0] size,
                                         input int unsigned beat);
    logic [63:0] aligned;
    if (beat == 0) return start;
    aligned = (64'(start) >> size) << size;
    return addr_t'(aligned + (64'(beat) << size));
  endfunction

  function automatic bit crosses_page(input addr_t start, input logic [7:0] len,
                                      input logic [2:0] size);
    logic [63:0] last;
    last = ((64'(start) >> size) << size) + ((64'(len) + 1) << size) - 1;
    return (64'(start) >> PAGE_SHIFT) != (last >> PAGE_SHIFT);
  endfunction

  function automatic bit in_error_range(input addr_t address, input bit is_write);
    logic [63:0] base;
    logic [63:0] top;
    base = (64'(address) >> WORD_SHIFT) << WORD_SHIFT;
    top  = base + STRB_WIDTH - 1;
    foreach (error_ranges[i]) begin
      if ((is_write ? error_ranges[i].on_write : error_ranges[i].on_read) &&
          base <= 64'(error_ranges[i].hi) && top >= 64'(error_ranges[i].lo))
        return 1;
    end
    return 0;
  endfunction

  function automatic index_t word_index(input addr_t address);
    return index_t'(address >> WORD_SHIFT);
  endfunction

  function automatic beat_key_t beat_key(input tag_t tag, input int unsigned beat);
    return {tag, beat[BEAT_WIDTH-1:0]};
  endfunction

  // error ranges
  task automatic add_error_range(input addr_t lo, input addr_t hi, input bit on_read,
                                 input bit on_write);
    error_ranges.push_back('{lo: lo, hi: hi, on_read: on_read, on_write: on_write});
  endtask

  task automatic clear_error_ranges();
    error_ranges.delete();
  endtask

  // file parsing
  function automatic token_queue_t split_line(input string line);
    token_queue_t tokens;
    string        word;
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") break;
      if (line[i] inside {" ", "\t", "\n", CARRIAGE_RETURN}) begin
        if (word.len() > 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) tokens.push_back(word);
    return tokens;
  endfunction

  function automatic bit parse_hex(input string text, output data_t value);
    int digit;
    int digits;
    value  = '0;
    digits = 0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] >= "0" && text[i] <= "9") digit = text[i] - "0";
      else if (text[i] >= "a" && text[i] <= "f") digit = text[i] - "a" + 10;
      else if (text[i] >= "A" && text[i] <= "F") digit = text[i] - "A" + 10;
      else if (text[i] == "_") continue;
      else return 0;
      value = (value << 4) | data_t'(digit);
      digits++;
    end
    return digits > 0 && digits <= DATA_WIDTH / 4;
  endfunction

  function automatic bit parse_address(input string text, output addr_t address);
    data_t value;
    if (!parse_hex(text, value)) return 0;
    address = addr_t'(value);
    return (value >> ADDR_WIDTH) == '0;
  endfunction

  // error range lines, hex, inclusive byte addresses:
  //   lo hi R|W|RW
  task automatic load_errors(input string path);
    int           file;
    int           line_number;
    string        line;
    token_queue_t tokens;
    addr_t        lo;
    addr_t        hi;
    bit           ok;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%m: cannot open %s", path);
    line_number = 0;
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      tokens = split_line(line);
      if (tokens.size() == 0) continue;
      ok = tokens.size() == 3;
      if (ok) ok = parse_address(tokens[0], lo);
      if (ok) ok = parse_address(tokens[1], hi);
      if (ok) ok = tokens[2] inside {"R", "W", "RW"} && hi >= lo;
      if (!ok) $fatal(1, "%s:%0d: bad line '%s'", path, line_number, line);
      add_error_range(lo, hi, tokens[2] != "W", tokens[2] != "R");
    end
    $fclose(file);
  endtask

  // Memory files hold one word a line, hex without prefix, and the mask only in expected
  // files. The address is a byte address aligned to the data width.
  //   addr data [mask]
  task automatic load(input string path);
    int           file;
    int           line_number;
    string        line;
    token_queue_t tokens;
    addr_t        address;
    data_t        data;
    bit           ok;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%m: cannot open %s", path);
    line_number = 0;
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      tokens = split_line(line);
      if (tokens.size() == 0) continue;
      ok = tokens.size() == 2;
      if (ok) ok = parse_address(tokens[0], address);
      if (ok) ok = parse_hex(tokens[1], data);
      if (!ok || address[WORD_SHIFT-1:0] != '0)
        $fatal(1, "%s:%0d: bad line '%s'", path, line_number, line);
      memory[word_index(address)] = data;
    end
    $fclose(file);
  endtask

  task automatic dump(input string path, input addr_t lo, input addr_t hi);
    int     file;
    index_t index;
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "%m: cannot create %s", path);
    // next() from a key that is absent finds nothing in Verilator, so walk from first()
    if (memory.first(index)) begin
      do begin
        if (index > word_index(hi)) break;
        if (index >= word_index(lo))
          $fdisplay(file, "%h %h", addr_t'({index, WORD_SHIFT'(0)}), memory[index]);
      end while (memory.next(
          index
      ));
    end
    $fclose(file);
  endtask

  // Listed words are compared under their mask. With strict set, a word in the range that
  // the bus wrote and the file does not list also counts.
  task automatic compare(input string path, input addr_t lo, input addr_t hi, input bit strict,
                         output int mismatches);
    int           file;
    int           line_number;
    string        line;
    token_queue_t tokens;
    addr_t        address;
    data_t        expected;
    data_t        mask;
    data_t        actual;
    bit           listed      [index_t];
    index_t       index;
    bit           ok;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%m: cannot open %s", path);
    mismatches  = 0;
    line_number = 0;
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      tokens = split_line(line);
      if (tokens.size() == 0) continue;
      mask = '1;
      ok   = tokens.size() inside {2, 3};
      if (ok) ok = parse_address(tokens[0], address);
      if (ok) ok = parse_hex(tokens[1], expected);
      if (ok && tokens.size() == 3) ok = parse_hex(tokens[2], mask);
      if (!ok || address[WORD_SHIFT-1:0] != '0)
        $fatal(1, "%s:%0d: bad line '%s'", path, line_number, line);
      if (address < lo || address > hi) continue;
      index = word_index(address);
      listed[index] = 1;
      actual = memory.exists(index) ? memory[index] : '0;
      if (((actual ^ expected) & mask) != '0) begin
        if (mismatches < REPORT_LIMIT)
          $display(
              "%m: %s:%0d: word %h holds %h, expected %h under mask %h",
              path,
              line_number,
              address,
              actual,
              expected,
              mask
          );
        mismatches++;
      end
    end
    $fclose(file);

    // unlisted writes
    if (strict) begin
      if (written.first(index)) begin
        do begin
          if (index > word_index(hi)) break;
          if (index >= word_index(lo) && !listed.exists(index)) begin
            if (mismatches < REPORT_LIMIT)
              $display(
                  "%m: %s: word %h written but not expected", path, addr_t'({index, WORD_SHIFT'(0)})
              );
            mismatches++;
          end
        end while (written.next(
            index
        ));
      end
    end
  endtask

  function automatic data_t peek(input addr_t address);
    return memory.exists(word_index(address)) ? memory[word_index(address)] : '0;
  endfunction

  // queries
  function automatic int unsigned outstanding();
    return write_data_queue.size() + write_response_queue.size() + read_queue.size();
  endfunction

  function automatic int unsigned write_count();
    return write_log.size();
  endfunction

  task automatic get_write(input int unsigned index, output id_t id, output addr_t addr,
                           output logic [7:0] len, output logic [1:0] resp,
                           output longint unsigned aw_cycle, output longint unsigned b_cycle,
                           output bit completed);
    if (index >= write_log.size()) $fatal(1, "%m: write %0d not logged", index);
    id        = write_log[index].id;
    addr      = write_log[index].addr;
    len       = write_log[index].len;
    resp      = write_log[index].resp;
    aw_cycle  = write_log[index].aw_cycle;
    b_cycle   = write_log[index].b_cycle;
    completed = write_log[index].completed;
  endtask

  function automatic bit write_overlaps(input int unsigned index, input addr_t lo, input addr_t hi);
    logic [63:0] first;
    logic [63:0] last;
    first = 64'(write_log[index].addr);
    last = ((first >> write_log[index].size) << write_log[index].size) +
        ((64'(write_log[index].len) + 1) << write_log[index].size) - 1;
    return first <= 64'(hi) && last >= 64'(lo);
  endfunction

  // Cycle of the last write response for a write touching [lo, hi], or -1 when there is none.
  function automatic longint last_write_response(input addr_t lo, input addr_t hi);
    longint latest;
    latest = -1;
    foreach (write_log[i]) begin
      if (!write_log[i].completed || longint'(write_log[i].b_cycle) <= latest) continue;
      if (write_overlaps(i, lo, hi)) latest = longint'(write_log[i].b_cycle);
    end
    return latest;
  endfunction

  function automatic int unsigned pending_writes(input addr_t lo, input addr_t hi);
    int unsigned count;
    count = 0;
    foreach (write_log[i]) begin
      if (!write_log[i].completed && !write_log[i].dropped && write_overlaps(i, lo, hi)) count++;
    end
    return count;
  endfunction

  function automatic int unsigned violations(input string name);
    return violation_counts.exists(name) ? violation_counts[name] : 0;
  endfunction

  function automatic int unsigned violation_total();
    int unsigned total;
    total = 0;
    foreach (violation_counts[name]) total += violation_counts[name];
    return total;
  endfunction

  task automatic report();
    $display("%m: AW %0d, W beats %0d, B %0d (%0d SLVERR), AR %0d, R beats %0d (%0d SLVERR)",
             aw_count, w_beat_count, b_count, b_error_count, ar_count, r_beat_count, r_error_count);
    $display("%m: peak outstanding %0d writes and %0d reads, %0d unwritten words read",
             max_writes_seen, max_reads_seen, unwritten_read_count);
  endtask

  function automatic void violation(input string name, input string message);
    violation_counts[name] = violations(name) + 1;
    if (fatal_on_violation) $fatal(1, "bnc_axi_mem: %s at cycle %0d", message, cycle);
    $display("bnc_axi_mem: %s at cycle %0d", message, cycle);
  endfunction

  // channel handling
  function automatic void accept_write_address();
    burst_t        burst;
    write_record_t record;
    burst           = '0;
    burst.tag       = tag_t'(write_log.size());
    burst.id        = i_awid;
    burst.addr      = i_awaddr;
    burst.len       = i_awlen;
    burst.size      = i_awsize;
    record          = '0;
    record.id       = i_awid;
    record.addr     = i_awaddr;
    record.len      = i_awlen;
    record.size     = i_awsize;
    record.aw_cycle = cycle;
    write_log.push_back(record);
    write_data_queue.push_back(burst);
    aw_count++;
  endfunction

  function automatic void accept_write_beat();
    burst_t head;
    addr_t  address;
    head    = write_data_queue[0];
    address = beat_address(head.addr, head.size, head.beat);
    if (in_error_range(address, 1)) head.error = 1;
    else staged_beats[beat_key(head.tag, head.beat)] = '{word_index(address), i_wdata, i_wstrb};
    write_log[head.tag].last_w_cycle = cycle;
    w_beat_count++;
    head.beat++;
    if (head.beat > head.len) begin
      head.due = cycle + draw_range(b_delay_min, b_delay_max);
      void'(write_data_queue.pop_front());
      write_response_queue.push_back(head);
    end else begin
      write_data_queue[0] = head;
    end
  endfunction

  function automatic void finish_write();
    burst_t    burst;
    beat_key_t key;
    data_t     word;
    int        position;
    position = -1;
    foreach (write_response_queue[i]) if (write_response_queue[i].tag == b_tag) position = i;
    burst = write_response_queue[position];
    write_response_queue.delete(position);

    // commit on the response, so a read ordered after it sees the data
    for (int unsigned beat = 0; beat <= burst.len; beat++) begin
      key = beat_key(burst.tag, beat);
      if (!staged_beats.exists(key)) continue;
      word = memory.exists(staged_beats[key].index) ? memory[staged_beats[key].index] : '0;
      for (int unsigned lane = 0; lane < STRB_WIDTH; lane++)
      if (staged_beats[key].strb[lane]) word[lane*8+:8] = staged_beats[key].data[lane*8+:8];
      memory[staged_beats[key].index]  = word;
      written[staged_beats[key].index] = 1;
      staged_beats.delete(key);
    end

    write_log[burst.tag].completed = 1;
    write_log[burst.tag].b_cycle = cycle;
    write_log[burst.tag].resp = burst.error ? RESP_SLVERR : RESP_OKAY;
    b_count++;
    if (burst.error) b_error_count++;
    b_active = 0;
  endfunction

  // Read data is taken when the address is accepted, so a read that overtakes an
  // unanswered write returns the old data.
  function automatic void accept_read_address();
    burst_t     burst;
    addr_t      address;
    read_beat_t beat_data;
    burst      = '0;
    burst.tag  = read_tag_next;
    burst.id   = i_arid;
    burst.addr = i_araddr;
    burst.len  = i_arlen;
    burst.size = i_arsize;
    burst.due  = cycle + draw_range(r_delay_min, r_delay_max);
    for (int unsigned beat = 0; beat <= i_arlen; beat++) begin
      address = beat_address(i_araddr, i_arsize, beat);
      if (in_error_range(address, 0)) begin
        beat_data = '{'0, RESP_SLVERR};
      end else begin
        if (!memory.exists(word_index(address))) unwritten_read_count++;
        beat_data = '{peek(address), RESP_OKAY};
      end
      read_beats[beat_key(burst.tag, beat)] = beat_data;
    end
    read_queue.push_back(burst);
    read_tag_next++;
    ar_count++;
  endfunction

  function automatic void finish_read_beat();
    int     position;
    burst_t burst;
    position = -1;
    foreach (read_queue[i]) if (read_queue[i].tag == r_tag) position = i;
    burst = read_queue[position];
    if (read_beats[beat_key(burst.tag, burst.beat)].resp != RESP_OKAY) r_error_count++;
    read_beats.delete(beat_key(burst.tag, burst.beat));
    r_beat_count++;
    burst.beat++;
    if (burst.beat > burst.len) begin
      read_queue.delete(position);
      r_count++;
    end else begin
      read_queue[position] = burst;
    end
    r_active   = 0;
    r_gap_left = draw_range(0, r_gap_max);
  endfunction

  // Out of order across IDs, in order within one: only the oldest entry of an ID may go.
  function automatic bit oldest_of_id(ref burst_t queue[$], input int position);
    for (int i = 0; i < position; i++) if (queue[i].id == queue[position].id) return 0;
    return 1;
  endfunction

  function automatic void choose_response();
    int candidates[$];
    int pick;
    if (cycle < b_hold_until) return;
    foreach (write_response_queue[i])
    if (write_response_queue[i].due <= cycle && oldest_of_id(write_response_queue, i))
      candidates.push_back(i);
    if (candidates.size() == 0) return;
    pick     = candidates[next_random()%candidates.size()];
    b_active = 1;
    b_tag    = write_response_queue[pick].tag;
    o_bid   <= write_response_queue[pick].id;
    o_bresp <= write_response_queue[pick].error ? RESP_SLVERR : RESP_OKAY;
  endfunction

  function automatic void choose_read_beat();
    int         candidates[$];
    int         pick;
    burst_t     burst;
    read_beat_t beat_data;
    foreach (read_queue[i]) begin
      if (!interleave && read_queue[i].beat != 0) begin
        candidates = '{i};
        break;
      end
      if (read_queue[i].due <= cycle && oldest_of_id(read_queue, i)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return;
    pick      = candidates[next_random()%candidates.size()];
    burst     = read_queue[pick];
    beat_data = read_beats[beat_key(burst.tag, burst.beat)];
    r_active  = 1;
    r_tag     = burst.tag;
    o_rid   <= burst.id;
    o_rdata <= beat_data.data;
    o_rresp <= beat_data.resp;
    o_rlast <= burst.beat == burst.len;
  endfunction

  function automatic void flush();
    foreach (write_log[i]) if (!write_log[i].completed) write_log[i].dropped = 1;
    write_data_queue.delete();
    write_response_queue.delete();
    read_queue.delete();
    staged_beats.delete();
    read_beats.delete();
    b_active   = 0;
    r_active   = 0;
    r_gap_left = 0;
  endfunction

  initial begin
    reseed(SEED);
    set_backpressure(70, 70, 70);
    set_latency(0, 8, 2, 16, 2);
    set_interleave(1);
    set_fatal(1);
    b_hold_until         = 0;
    cycle                = 0;
    read_tag_next        = '0;
    aw_count             = 0;
    w_beat_count         = 0;
    b_count              = 0;
    b_error_count        = 0;
    ar_count             = 0;
    r_beat_count         = 0;
    r_count              = 0;
    r_error_count        = 0;
    unwritten_read_count = 0;
    max_writes_seen      = 0;
    max_reads_seen       = 0;
    b_active             = 0;
    r_active             = 0;
    r_gap_left           = 0;
    awready_r            = 1'b0;
    wready_r             = 1'b0;
    arready_r            = 1'b0;
    bvalid_r             = 1'b0;
    o_bid                = '0;
    o_bresp              = '0;
    rvalid_r             = 1'b0;
    o_rid                = '0;
    o_rdata              = '0;
    o_rresp              = '0;
    o_rlast              = 1'b0;
    w_beat_r             = '0;
    w_len_r              = '0;
  end

  // Handshakes are taken from the values before the edge and the next cycle's outputs are
  // scheduled, so the model behaves like registered logic.
  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      flush();
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      arready_r <= 1'b0;
      bvalid_r  <= 1'b0;
      rvalid_r  <= 1'b0;
    end else begin
      if (i_awvalid && awready_r) accept_write_address();
      if (i_wvalid && wready_r) accept_write_beat();
      if (bvalid_r && i_bready) finish_write();
      if (i_arvalid && arready_r) accept_read_address();
      if (rvalid_r && i_rready) finish_read_beat();

      if (write_data_queue.size() + write_response_queue.size() > max_writes_seen)
        max_writes_seen = write_data_queue.size() + write_response_queue.size();
      if (read_queue.size() > max_reads_seen) max_reads_seen = read_queue.size();

      // ready and valid for the next cycle
      awready_r <= write_data_queue.size() + write_response_queue.size() < MAX_WRITES &&
          draw_percent(
          aw_ready_percent
      );
      wready_r <= write_data_queue.size() > 0 && draw_percent(w_ready_percent);
      arready_r <= read_queue.size() < MAX_READS && draw_percent(ar_ready_percent);
      if (write_data_queue.size() > 0) begin
        w_beat_r <= write_data_queue[0].beat;
        w_len_r  <= write_data_queue[0].len;
      end
      if (!b_active) choose_response();
      bvalid_r <= b_active;
      if (!r_active) begin
        if (r_gap_left > 0) r_gap_left--;
        else choose_read_beat();
      end
      rvalid_r <= r_active;
    end
  end

  // handshake rules
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !o_awready |=> i_awvalid)
  else violation("aw_hold", "AWVALID dropped before AWREADY");
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !o_awready |=> $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot}
  ))
  else violation("aw_stable", "AW payload changed while waiting");
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !o_wready |=> i_wvalid)
  else violation("w_hold", "WVALID dropped before WREADY");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !o_wready |=> $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else violation("w_stable", "W payload changed while waiting");
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !o_arready |=> i_arvalid)
  else violation("ar_hold", "ARVALID dropped before ARREADY");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !o_arready |=> $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot}
  ))
  else violation("ar_stable", "AR payload changed while waiting");
  a_b_ready_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bvalid && !i_bready |=> o_bvalid)
  else violation("b_hold", "model withdrew BVALID");
  a_r_ready_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ))
  else violation("r_hold", "model withdrew or changed R");

  // burst rules
  a_aw_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid && o_awready |-> i_awburst == BURST_INCR && i_awsize <= WORD_SHIFT)
  else violation("aw_burst", "write burst is not INCR or wider than the bus");
  a_ar_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid && o_arready |-> i_arburst == BURST_INCR && i_arsize <= WORD_SHIFT)
  else violation("ar_burst", "read burst is not INCR or wider than the bus");
  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && o_awready |-> !crosses_page(
      i_awaddr, i_awlen, i_awsize
  ))
  else violation("aw_page", $sformatf("write burst at %h crosses 4 KB", i_awaddr));
  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && o_arready |-> !crosses_page(
      i_araddr, i_arlen, i_arsize
  ))
  else violation("ar_page", $sformatf("read burst at %h crosses 4 KB", i_araddr));
  a_wlast_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wvalid && o_wready && i_wlast |-> 9'(w_len_r) == w_beat_r)
  else violation("wlast_early", "WLAST before the last beat of the burst");
  a_wlast_missing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wvalid && o_wready && !i_wlast |-> 9'(w_len_r) != w_beat_r)
  else violation("wlast_missing", "no WLAST on the last beat of the burst");

endmodule
