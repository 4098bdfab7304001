module bnc_axil_host #(
    parameter int unsigned SEED       = 1,
    parameter int unsigned ADDR_WIDTH = 16,
    parameter int unsigned DATA_WIDTH = 32,
    parameter int unsigned MAX_DELAY  = 3
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic                    o_awvalid,
    input  logic                    i_awready,
    output logic [  ADDR_WIDTH-1:0] o_awaddr,
    output logic [             2:0] o_awprot,
    output logic                    o_wvalid,
    input  logic                    i_wready,
    output logic [  DATA_WIDTH-1:0] o_wdata,
    output logic [DATA_WIDTH/8-1:0] o_wstrb,
    input  logic                    i_bvalid,
    output logic                    o_bready,
    input  logic [             1:0] i_bresp,
    output logic                    o_arvalid,
    input  logic                    i_arready,
    output logic [  ADDR_WIDTH-1:0] o_araddr,
    output logic [             2:0] o_arprot,
    input  logic                    i_rvalid,
    output logic                    o_rready,
    input  logic [  DATA_WIDTH-1:0] i_rdata,
    input  logic [             1:0] i_rresp,
    input  logic                    i_event_valid,
    input  logic [            63:0] i_event_value,
    input  logic [             7:0] i_pins
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam byte CARRIAGE_RETURN = 8'd13;
  localparam int unsigned RECORD_WORDS = 8;
  localparam logic [ADDR_WIDTH-1:0] COMPL_ENTRY = 'h0300;
  localparam logic [ADDR_WIDTH-1:0] COMPL_POP = 'h0320;
  localparam logic [ADDR_WIDTH-1:0] COMPL_LEVEL = 'h0324;
  localparam logic [DATA_WIDTH-1:0] LEVEL_MASK = 'h3F;

  typedef logic [ADDR_WIDTH-1:0] addr_t;
  typedef logic [DATA_WIDTH-1:0] data_t;
  typedef string token_queue_t[$];
  typedef logic [RECORD_WORDS-1:0][DATA_WIDTH-1:0] record_t;

  // expected completion records by TAG, and the TAGs collected so far
  record_t                expected_words   [int unsigned];
  record_t                expected_masks   [int unsigned];
  int unsigned            collected        [int unsigned];
  int unsigned            collect_commands;

  logic            [63:0] random_state;
  int unsigned            valid_delay_max;
  int unsigned            ready_delay_max;
  bit                     bus_busy;
  longint unsigned        cycle;
  int unsigned            reset_count;
  bit                     reset_seen;
  bit                     last_aborted;
  bit                     last_script_cut;
  int unsigned            write_count;
  int unsigned            read_count;

  logic                   awvalid_r;
  logic                   wvalid_r;
  logic                   bready_r;
  logic                   arvalid_r;
  logic                   rready_r;

  // Valid and ready drop with reset in the same cycle, so a transfer never completes in reset.
  assign o_awvalid = awvalid_r && i_rst_n;
  assign o_wvalid  = wvalid_r && i_rst_n;
  assign o_bready  = bready_r && i_rst_n;
  assign o_arvalid = arvalid_r && i_rst_n;
  assign o_rready  = rready_r && i_rst_n;

  // random source
  function automatic void reseed(input int unsigned seed);
    random_state = {32'h6a09_e667, seed} ^ 64'hbb67_ae85_84ca_a73b;
    if (random_state == '0) random_state = 64'h1;
  endfunction

  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[63:32];
  endfunction

  function automatic int unsigned draw_delay(input int unsigned limit);
    return limit == 0 ? 0 : next_random() % (limit + 1);
  endfunction

  task automatic set_delays(input int unsigned valid_max, input int unsigned ready_max);
    valid_delay_max = valid_max;
    ready_delay_max = ready_max;
  endtask

  initial begin
    reseed(SEED);
    set_delays(MAX_DELAY, MAX_DELAY);
    bus_busy         = 0;
    cycle            = 0;
    reset_count      = 0;
    reset_seen       = 0;
    last_aborted     = 0;
    last_script_cut  = 0;
    write_count      = 0;
    read_count       = 0;
    collect_commands = 0;
    awvalid_r        = 1'b0;
    wvalid_r         = 1'b0;
    bready_r         = 1'b0;
    arvalid_r        = 1'b0;
    rready_r         = 1'b0;
    o_awaddr         = '0;
    o_awprot         = '0;
    o_wdata          = '0;
    o_wstrb          = '0;
    o_araddr         = '0;
    o_arprot         = '0;
  end

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n && !reset_seen) reset_count++;
    reset_seen = !i_rst_n;
  end

  // bus ownership
  task automatic acquire();
    while (bus_busy) @(posedge i_clk);
    bus_busy     = 1;
    last_aborted = 0;
  endtask

  task automatic abort_access();
    awvalid_r <= 1'b0;
    wvalid_r  <= 1'b0;
    bready_r  <= 1'b0;
    arvalid_r <= 1'b0;
    rready_r  <= 1'b0;
    last_aborted = 1;
    bus_busy     = 0;
  endtask

  // Tasks are called just after a rising edge and return just after one. Inputs read
  // right after the edge still hold the values the edge sampled.
  task automatic write32(input addr_t addr, input data_t data, output logic [1:0] resp);
    int unsigned aw_wait;
    int unsigned w_wait;
    int unsigned b_wait;
    bit          aw_done;
    bit          w_done;

    acquire();
    aw_wait = draw_delay(valid_delay_max);
    w_wait  = draw_delay(valid_delay_max);
    b_wait  = draw_delay(ready_delay_max);
    aw_done = 0;
    w_done  = 0;
    resp    = RESP_SLVERR;
    o_awaddr <= addr;
    o_awprot <= '0;
    o_wdata  <= data;
    o_wstrb  <= '1;

    // address and data
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_wait == 0) awvalid_r <= 1'b1;
      if (!w_done && w_wait == 0) wvalid_r <= 1'b1;
      @(posedge i_clk);
      if (!i_rst_n) begin
        abort_access();
        return;
      end
      if (awvalid_r && i_awready) begin
        aw_done = 1;
        awvalid_r <= 1'b0;
      end
      if (wvalid_r && i_wready) begin
        w_done = 1;
        wvalid_r <= 1'b0;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
    end

    // response
    forever begin
      if (b_wait == 0) bready_r <= 1'b1;
      @(posedge i_clk);
      if (!i_rst_n) begin
        abort_access();
        return;
      end
      if (bready_r && i_bvalid) begin
        resp = i_bresp;
        bready_r <= 1'b0;
        break;
      end
      if (b_wait > 0) b_wait--;
    end
    write_count++;
    bus_busy = 0;
  endtask

  task automatic read32(input addr_t addr, output data_t data, output logic [1:0] resp);
    int unsigned ar_wait;
    int unsigned r_wait;

    acquire();
    ar_wait = draw_delay(valid_delay_max);
    r_wait  = draw_delay(ready_delay_max);
    data    = '0;
    resp    = RESP_SLVERR;
    o_araddr <= addr;
    o_arprot <= '0;

    // address
    forever begin
      if (ar_wait == 0) arvalid_r <= 1'b1;
      @(posedge i_clk);
      if (!i_rst_n) begin
        abort_access();
        return;
      end
      if (arvalid_r && i_arready) begin
        arvalid_r <= 1'b0;
        break;
      end
      if (ar_wait > 0) ar_wait--;
    end

    // data
    forever begin
      if (r_wait == 0) rready_r <= 1'b1;
      @(posedge i_clk);
      if (!i_rst_n) begin
        abort_access();
        return;
      end
      if (rready_r && i_rvalid) begin
        data = i_rdata;
        resp = i_rresp;
        rready_r <= 1'b0;
        break;
      end
      if (r_wait > 0) r_wait--;
    end
    read_count++;
    bus_busy = 0;
  endtask

  // Returns with matched clear on a timeout, an error response or a reset.
  task automatic poll_until(input addr_t addr, input data_t mask, input data_t value,
                            input longint unsigned timeout, output bit matched, output data_t data,
                            output logic [1:0] resp);
    longint unsigned deadline;
    deadline = cycle + timeout;
    matched  = 0;
    forever begin
      read32(addr, data, resp);
      if (last_aborted || resp != RESP_OKAY) return;
      if ((data & mask) == (value & mask)) begin
        matched = 1;
        return;
      end
      if (cycle >= deadline) return;
    end
  endtask

  task automatic poll32(input addr_t addr, input data_t mask, input data_t value,
                        input longint unsigned timeout);
    bit          matched;
    data_t       data;
    logic  [1:0] resp;
    poll_until(addr, mask, value, timeout, matched, data, resp);
    if (!matched && !last_aborted)
      $fatal(
          1,
          "%m: poll of %h for %h under mask %h failed, last read %h resp %0d",
          addr,
          value,
          mask,
          data,
          resp
      );
  endtask

  // The testbench raises events from other ports (a memory write address, for one), so a
  // script can time an access against them.
  task automatic wait_event(input logic [63:0] value, input longint unsigned timeout,
                            output bit matched);
    longint unsigned deadline;
    int unsigned     start_reset_count;
    deadline          = cycle + timeout;
    start_reset_count = reset_count;
    matched           = 0;
    while (cycle < deadline && reset_count == start_reset_count) begin
      @(posedge i_clk);
      if (i_event_valid && i_event_value == value) begin
        matched = 1;
        return;
      end
    end
  endtask

  task automatic wait_pins(input logic [7:0] mask, input logic [7:0] value,
                           input longint unsigned timeout, output bit matched);
    longint unsigned deadline;
    int unsigned     start_reset_count;
    deadline          = cycle + timeout;
    start_reset_count = reset_count;
    matched           = 0;
    while (reset_count == start_reset_count) begin
      if ((i_pins & mask) == (value & mask)) begin
        matched = 1;
        return;
      end
      if (cycle >= deadline) return;
      @(posedge i_clk);
    end
  endtask

  // completion records, one line each: tag word0 mask0 ... word7 mask7, hex
  task automatic load_completions(input string path);
    int                  file;
    int                  line_number;
    string               line;
    token_queue_t        tokens;
    logic         [63:0] value;
    int unsigned         tag;
    record_t             words;
    record_t             masks;
    string               word_text;
    string               mask_text;
    bit                  ok;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%m: cannot open %s", path);
    line_number = 0;
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      tokens = split_line(line);
      if (tokens.size() == 0) continue;
      ok = tokens.size() == 1 + 2 * RECORD_WORDS;
      if (ok) ok = parse_number(tokens[0], 16, value);
      if (!ok) $fatal(1, "%s:%0d: bad line '%s'", path, line_number, line);
      tag = int'(value[15:0]);
      if (expected_words.exists(tag))
        $fatal(1, "%s:%0d: tag %h listed twice", path, line_number, tag);
      for (int word = 0; word < RECORD_WORDS; word++) begin
        word_text = tokens[1+2*word];
        mask_text = tokens[2+2*word];
        ok = parse_number(word_text, 16, value);
        words[word] = value[DATA_WIDTH-1:0];
        if (ok) ok = parse_number(mask_text, 16, value);
        masks[word] = value[DATA_WIDTH-1:0];
        if (!ok) $fatal(1, "%s:%0d: bad line '%s'", path, line_number, line);
      end
      expected_words[tag] = words;
      expected_masks[tag] = masks;
    end
    $fclose(file);
  endtask

  function automatic int unsigned expected_count();
    return expected_words.num();
  endfunction

  // TAGs listed in the completion file that no collect command has taken
  function automatic int unsigned missing_completions();
    int unsigned missing;
    missing = 0;
    foreach (expected_words[tag]) begin
      if (!collected.exists(tag)) begin
        $display("%m: no completion collected for tag %04h", tag);
        missing++;
      end
    end
    return missing;
  endfunction

  // Takes the head completion once COMPL_LEVEL is nonzero, compares it with the record of its
  // TAG and pops it. want_tag below zero accepts any TAG. failure is empty on success.
  task automatic collect_one(input longint unsigned timeout, input int want_tag,
                             output string failure);
    longint unsigned       deadline;
    data_t                 data;
    logic            [1:0] resp;
    record_t               words;
    int unsigned           tag;

    failure  = "";
    deadline = cycle + timeout;

    // wait for an entry
    forever begin
      read32(COMPL_LEVEL, data, resp);
      if (last_aborted) return;
      if (resp != RESP_OKAY) begin
        failure = $sformatf("COMPL_LEVEL read answered %0d", resp);
        return;
      end
      if ((data & LEVEL_MASK) != 0) break;
      if (cycle >= deadline) begin
        failure = $sformatf("no completion within %0d cycles", timeout);
        return;
      end
    end

    // head record
    for (int word = 0; word < RECORD_WORDS; word++) begin
      read32(COMPL_ENTRY + ADDR_WIDTH'(4 * word), data, resp);
      if (last_aborted) return;
      if (resp != RESP_OKAY) begin
        failure = $sformatf("COMPL_ENTRY%0d read answered %0d", word, resp);
        return;
      end
      words[word] = data;
    end
    tag = int'(words[0][15:0]);
    $display("%m: completion of tag %04h at cycle %0d: %h %h %h %h %h %h %h %h", tag, cycle,
             words[0], words[1], words[2], words[3], words[4], words[5], words[6], words[7]);

    if (want_tag >= 0 && tag != want_tag) begin
      failure = $sformatf("completion of tag %04h where tag %04h was expected next", tag, want_tag);
      return;
    end
    if (!expected_words.exists(tag)) begin
      failure = $sformatf("completion of unknown tag %04h", tag);
      return;
    end
    if (collected.exists(tag)) begin
      failure = $sformatf("second completion of tag %04h", tag);
      return;
    end
    collected[tag] = 1;
    for (int word = 0; word < RECORD_WORDS; word++) begin
      if ((words[word] & expected_masks[tag][word]) !=
          (expected_words[tag][word] & expected_masks[tag][word])) begin
        failure = {
          failure,
          $sformatf(
              " word %0d read %h expected %h under mask %h;",
              word,
              words[word],
              expected_words[tag][word],
              expected_masks[tag][word]
          )
        };
      end
    end
    if (failure != "") failure = $sformatf("completion of tag %04h differs:%s", tag, failure);

    write32(COMPL_POP, '1, resp);
    if (!last_aborted && resp != RESP_OKAY && failure == "")
      failure = $sformatf("COMPL_POP answered %0d", resp);
  endtask

  // script parsing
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

  function automatic bit parse_number(input string text, input int unsigned radix,
                                      output logic [63:0] value);
    int digit;
    value = '0;
    if (text.len() == 0) return 0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] >= "0" && text[i] <= "9") digit = text[i] - "0";
      else if (radix == 16 && text[i] >= "a" && text[i] <= "f") digit = text[i] - "a" + 10;
      else if (radix == 16 && text[i] >= "A" && text[i] <= "F") digit = text[i] - "A" + 10;
      else if (text[i] == "_") continue;
      else return 0;
      value = value * radix + digit;
    end
    return 1;
  endfunction

  function automatic bit parse_resp(input string text, output logic [1:0] resp);
    case (text)
      "OKAY":   resp = RESP_OKAY;
      "EXOKAY": resp = RESP_EXOKAY;
      "SLVERR": resp = RESP_SLVERR;
      "DECERR": resp = RESP_DECERR;
      default: begin
        resp = RESP_OKAY;
        return 0;
      end
    endcase
    return 1;
  endfunction

  // register script lines, '#' starts a comment, hex fields without prefix:
  //   W addr data [resp]               write, response OKAY unless given
  //   R addr expected mask [resp]      read, compare under mask
  //   P addr mask value timeout        read until (data & mask) == value, timeout in cycles
  //   D cycles                         idle, decimal
  //   C count timeout                  collect count completions in any order, decimal
  //   T tag timeout                    collect the next completion, which must carry tag
  //   E value timeout                  wait for an event with this value, hex, timeout decimal
  //   I mask value timeout             wait until (pins & mask) == value, hex, timeout decimal
  // resp is one of OKAY, EXOKAY, SLVERR, DECERR
  task automatic script(input string path, input bit stop_on_mismatch, output int mismatches);
    int                  file;
    int                  line_number;
    string               line;
    string               failure;
    token_queue_t        tokens;
    logic         [63:0] field             [4];
    logic         [ 1:0] expected_resp;
    logic         [ 1:0] resp;
    data_t               data;
    bit                  ok;
    bit                  matched;
    int unsigned         start_reset_count;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%m: cannot open %s", path);
    mismatches        = 0;
    line_number       = 0;
    last_script_cut   = 0;
    start_reset_count = reset_count;
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      tokens = split_line(line);
      if (tokens.size() == 0) continue;
      if (reset_count != start_reset_count) begin
        last_script_cut = 1;
        break;
      end

      // decode
      expected_resp = RESP_OKAY;
      case (tokens[0])
        "W": begin
          ok = tokens.size() inside {3, 4};
          if (ok) ok = parse_number(tokens[1], 16, field[0]);
          if (ok) ok = parse_number(tokens[2], 16, field[1]);
          if (ok && tokens.size() == 4) ok = parse_resp(tokens[3], expected_resp);
        end
        "R": begin
          ok = tokens.size() inside {4, 5};
          if (ok) ok = parse_number(tokens[1], 16, field[0]);
          if (ok) ok = parse_number(tokens[2], 16, field[1]);
          if (ok) ok = parse_number(tokens[3], 16, field[2]);
          if (ok && tokens.size() == 5) ok = parse_resp(tokens[4], expected_resp);
        end
        "P": begin
          ok = tokens.size() == 5;
          if (ok) ok = parse_number(tokens[1], 16, field[0]);
          if (ok) ok = parse_number(tokens[2], 16, field[1]);
          if (ok) ok = parse_number(tokens[3], 16, field[2]);
          if (ok) ok = parse_number(tokens[4], 10, field[3]);
        end
        "D": begin
          ok = tokens.size() == 2;
          if (ok) ok = parse_number(tokens[1], 10, field[0]);
        end
        "C": begin
          ok = tokens.size() == 3;
          if (ok) ok = parse_number(tokens[1], 10, field[0]);
          if (ok) ok = parse_number(tokens[2], 10, field[1]);
        end
        "I": begin
          ok = tokens.size() == 4;
          if (ok) ok = parse_number(tokens[1], 16, field[0]);
          if (ok) ok = parse_number(tokens[2], 16, field[1]);
          if (ok) ok = parse_number(tokens[3], 10, field[2]);
        end
        "E": begin
          ok = tokens.size() == 3;
          if (ok) ok = parse_number(tokens[1], 16, field[0]);
          if (ok) ok = parse_number(tokens[2], 10, field[1]);
        end
        "T": begin
          ok = tokens.size() == 3;
          if (ok) ok = parse_number(tokens[1], 16, field[0]);
          if (ok) ok = parse_number(tokens[2], 10, field[1]);
          if (ok) ok = field[0] < 'h10000;
        end
        default: ok = 0;
      endcase
      if (!ok) $fatal(1, "%s:%0d: bad line '%s'", path, line_number, line);

      // execute
      failure = "";
      case (tokens[0])
        "W": begin
          write32(field[0][ADDR_WIDTH-1:0], field[1][DATA_WIDTH-1:0], resp);
          if (!last_aborted && resp != expected_resp)
            failure = $sformatf("write response %0d, expected %0d", resp, expected_resp);
        end
        "R": begin
          read32(field[0][ADDR_WIDTH-1:0], data, resp);
          if (!last_aborted && resp != expected_resp)
            failure = $sformatf("read response %0d, expected %0d", resp, expected_resp);
          else if (!last_aborted && (data & field[2]) != (field[1] & field[2]))
            failure = $sformatf(
                "read %h, expected %h under mask %h",
                data,
                field[1][DATA_WIDTH-1:0],
                field[2][DATA_WIDTH-1:0]
            );
        end
        "P": begin
          poll_until(field[0][ADDR_WIDTH-1:0], field[1][DATA_WIDTH-1:0], field[2][DATA_WIDTH-1:0],
                     field[3], matched, data, resp);
          if (!last_aborted && !matched)
            failure = $sformatf(
                "poll gave up after %0d cycles, last read %h resp %0d", field[3], data, resp
            );
        end
        "C": begin
          collect_commands++;
          for (longint unsigned i = 0; i < field[0]; i++) begin
            collect_one(field[1], -1, failure);
            if (last_aborted || failure != "") break;
          end
        end
        "I": begin
          wait_pins(field[0][7:0], field[1][7:0], field[2], matched);
          if (!matched && reset_count == start_reset_count)
            failure = $sformatf(
                "pins %b under mask %b did not reach %b within %0d cycles",
                i_pins,
                field[0][7:0],
                field[1][7:0],
                field[2]
            );
        end
        "E": begin
          wait_event(field[0], field[1], matched);
          if (!matched && reset_count == start_reset_count)
            failure = $sformatf("no event %h within %0d cycles", field[0], field[1]);
        end
        "T": begin
          collect_commands++;
          collect_one(field[1], int'(field[0]), failure);
        end
        default: begin
          for (longint unsigned i = 0; i < field[0]; i++) begin
            @(posedge i_clk);
            if (reset_count != start_reset_count) break;
          end
        end
      endcase

      if (failure != "") begin
        mismatches++;
        if (stop_on_mismatch) $fatal(1, "%s:%0d: %s", path, line_number, failure);
        $display("%m: %s:%0d: %s", path, line_number, failure);
      end
      if (last_aborted) begin
        last_script_cut = 1;
        break;
      end
    end
    $fclose(file);
    if (last_script_cut) $display("%m: %s stopped by reset at line %0d", path, line_number);
  endtask

  task automatic run_script(input string path);
    int mismatches;
    script(path, 1, mismatches);
  endtask

  task automatic check_script(input string path, output int mismatches);
    script(path, 0, mismatches);
  endtask

  // handshake rules
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_awvalid && !i_awready |=> o_awvalid)
  else $fatal(1, "%m: AWVALID dropped before AWREADY");
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_awvalid && !i_awready |=> $stable(
      {o_awaddr, o_awprot}
  ))
  else $fatal(1, "%m: AW payload changed while waiting");
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wvalid && !i_wready |=> o_wvalid)
  else $fatal(1, "%m: WVALID dropped before WREADY");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wvalid && !i_wready |=> $stable(
      {o_wdata, o_wstrb}
  ))
  else $fatal(1, "%m: W payload changed while waiting");
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arvalid && !i_arready |=> o_arvalid)
  else $fatal(1, "%m: ARVALID dropped before ARREADY");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arvalid && !i_arready |=> $stable(
      {o_araddr, o_arprot}
  ))
  else $fatal(1, "%m: AR payload changed while waiting");
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bvalid && !o_bready |=> i_bvalid && $stable(
      i_bresp
  ))
  else $fatal(1, "%m: B response withdrawn or changed while waiting");
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rvalid && !o_rready |=> i_rvalid && $stable(
      {i_rdata, i_rresp}
  ))
  else $fatal(1, "%m: R data withdrawn or changed while waiting");

endmodule
