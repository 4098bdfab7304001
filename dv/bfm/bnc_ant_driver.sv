module bnc_ant_driver #(
    parameter int unsigned SEED = 1,
    parameter int unsigned PERIOD = 4,
    parameter int unsigned JITTER = 0,
    parameter int unsigned DATA_WIDTH = 32
) (
    input  logic                  i_clk,
    input  logic                  i_tready,
    output logic                  o_tvalid,
    output logic [DATA_WIDTH-1:0] o_tdata,
    output logic                  o_tuser,
    output logic                  o_busy,
    output logic                  o_done,
    output logic [          31:0] o_offered_count,
    output logic [          31:0] o_lost_count
);

  localparam byte CARRIAGE_RETURN = 8'd13;

  typedef enum logic [1:0] {
    ENTRY_SAMPLE,
    ENTRY_GAP,
    ENTRY_PERIOD
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e           kind;
    logic                  user;
    logic [DATA_WIDTH-1:0] value;
  } entry_t;

  typedef string token_queue_t[$];

  entry_t                       entries        [$];
  int unsigned                  next_entry;
  logic        [          63:0] random_state;

  int unsigned                  default_period;
  int unsigned                  default_jitter;
  int unsigned                  slot_period;
  int unsigned                  slot_jitter;
  int unsigned                  slot_cycle;
  int unsigned                  slot_offset;
  int unsigned                  gap_left;
  bit                           slot_full;
  logic        [DATA_WIDTH-1:0] slot_data;
  logic                         slot_user;
  bit                           start_pending;
  bit                           running;
  bit                           finished;

  // random source
  function automatic void reseed(input int unsigned seed);
    random_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    if (random_state == '0) random_state = 64'h1;
  endfunction

  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[63:32];
  endfunction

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

  // sample file lines, '#' starts a comment:
  //   xxxxxxxx    sample, hex, Q in [31:16] and I in [15:0]
  //   F xxxxxxxx  sample with TUSER set (frame start)
  //   G n         n empty sample slots, decimal
  //   P n         n cycles per slot from the next slot on, decimal
  task automatic load_file(input string path);
    int                  file;
    int                  line_number;
    string               line;
    token_queue_t        tokens;
    logic         [63:0] value;
    entry_t              entry;
    bit                  ok;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%m: cannot open %s", path);
    entries.delete();
    line_number = 0;
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      tokens = split_line(line);
      if (tokens.size() == 0) continue;
      entry = '0;
      if (tokens.size() == 1) begin
        entry.kind = ENTRY_SAMPLE;
        ok = parse_number(tokens[0], 16, value);
      end else if (tokens.size() == 2 && tokens[0] == "F") begin
        entry.kind = ENTRY_SAMPLE;
        entry.user = 1'b1;
        ok = parse_number(tokens[1], 16, value);
      end else if (tokens.size() == 2 && tokens[0] == "G") begin
        entry.kind = ENTRY_GAP;
        ok = parse_number(tokens[1], 10, value);
      end else if (tokens.size() == 2 && tokens[0] == "P") begin
        entry.kind = ENTRY_PERIOD;
        ok = parse_number(tokens[1], 10, value) && value != 0;
      end else begin
        ok = 0;
      end
      if (!ok || value >= 64'h1_0000_0000)
        $fatal(1, "%s:%0d: bad line '%s'", path, line_number, line);
      entry.value = value[DATA_WIDTH-1:0];
      entries.push_back(entry);
    end
    $fclose(file);
  endtask

  // control
  task automatic set_timing(input int unsigned period, input int unsigned jitter);
    if (period == 0) $fatal(1, "%m: period must be at least one cycle");
    default_period = period;
    default_jitter = jitter;
  endtask

  task automatic start(input string path);
    if (running || start_pending) $fatal(1, "%m: start while a file is playing");
    load_file(path);
    finished      = 0;
    start_pending = 1;
  endtask

  task automatic wait_done();
    while (start_pending || running) @(posedge i_clk);
  endtask

  // slot sequencing
  function automatic void open_slot();
    entry_t entry;
    slot_full = 0;
    if (gap_left > 0) begin
      gap_left--;
      return;
    end
    while (next_entry < entries.size()) begin
      entry = entries[next_entry];
      next_entry++;
      case (entry.kind)
        ENTRY_PERIOD: begin
          slot_period = entry.value;
          slot_jitter = default_jitter < slot_period ? default_jitter : slot_period - 1;
        end
        ENTRY_GAP: begin
          if (entry.value != 0) begin
            gap_left = entry.value - 1;
            return;
          end
        end
        default: begin
          slot_full   = 1;
          slot_data   = entry.value;
          slot_user   = entry.user;
          slot_offset = next_random() % (slot_jitter + 1);
          return;
        end
      endcase
    end
    running  = 0;
    finished = 1;
  endfunction

  initial begin
    reseed(SEED);
    set_timing(PERIOD, JITTER);
    running         = 0;
    start_pending   = 0;
    finished        = 0;
    o_tvalid        = 1'b0;
    o_tdata         = '0;
    o_tuser         = 1'b0;
    o_busy          = 1'b0;
    o_done          = 1'b0;
    o_offered_count = '0;
    o_lost_count    = '0;
  end

  // The source cannot be held, so TREADY only feeds the counters.
  always @(posedge i_clk) begin
    if (o_tvalid) begin
      o_offered_count <= o_offered_count + 1;
      if (!i_tready) o_lost_count <= o_lost_count + 1;
    end

    if (start_pending) begin
      start_pending = 0;
      running       = 1;
      next_entry    = 0;
      gap_left      = 0;
      slot_cycle    = 0;
      slot_period   = default_period;
      slot_jitter   = default_jitter < slot_period ? default_jitter : slot_period - 1;
    end

    o_tvalid <= 1'b0;
    if (running) begin
      if (slot_cycle == 0) open_slot();
      if (running) begin
        if (slot_full && slot_cycle == slot_offset) begin
          o_tvalid <= 1'b1;
          o_tdata  <= slot_data;
          o_tuser  <= slot_user;
        end
        slot_cycle++;
        if (slot_cycle >= slot_period) slot_cycle = 0;
      end
    end

    o_busy <= running;
    o_done <= finished;
  end

endmodule
