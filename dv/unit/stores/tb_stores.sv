module tb_stores;
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
  import bnc_weights_pkg::*;

  localparam int CYCLES = 24_000;
  localparam int RESET_AT = 15_000;
  localparam int RESET_CYCLES = 3;
  localparam int SHORT_RESET_AT = 20_000;
  localparam int WATCHDOG_CYCLES = 60_000;
  localparam int SC_WINDOW = 6;
  localparam int HISTORY = 8;
  localparam int ENTRY_W = $bits(weight_entry_t);
  localparam int ENTRY_WORDS = (ENTRY_W + 31) / 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");
  end

  function automatic sc_t window_sc(int pick);
    return pick < SC_WINDOW / 2 ? sc_t'(pick) : sc_t'(SC_MAX - SC_WINDOW + pick);
  endfunction

  function automatic weight_entry_t random_entry();
    logic [ENTRY_WORDS*32-1:0] bits;
    for (int word = 0; word < ENTRY_WORDS; word++) bits[word*32+:32] = $urandom;
    return weight_entry_t'(bits[ENTRY_W-1:0]);
  endfunction

  // The units register their reset once, so they are in reset from the cycle after rst_n falls
  // to the cycle after it rises. The models and checks follow this copy.
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  // reset window, stimulus of the last cycle before it and of the reset cycles
  logic in_reset;
  logic before_reset;
  logic after_reset;

  assign in_reset = !unit_rst_n;
  logic after_reset_next;

  assign before_reset = cycle == RESET_AT || cycle == SHORT_RESET_AT;
  assign after_reset = cycle == RESET_AT + RESET_CYCLES + 1 || cycle == SHORT_RESET_AT + 2;
  assign after_reset_next = cycle == RESET_AT + RESET_CYCLES + 2 || cycle == SHORT_RESET_AT + 3;

  initial begin
    void'($urandom(32'd2718));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (cycle == RESET_AT);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // a reset of one cycle
    wait (cycle == SHORT_RESET_AT);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // data-symbol ring

  logic sym_wr_valid = 1'b0;
  slot_t sym_wr_slot = '0;
  logic [ANT_W-1:0] sym_wr_antenna = '0;
  sc_t sym_wr_sc = '0;
  iq_t sym_wr_data = '0;
  logic sym_rd_valid = 1'b0;
  slot_t sym_rd_slot = '0;
  sc_t sym_rd_sc = '0;
  iq_t [NUM_ANT-1:0] sym_rd_data;

  bnc_symbol_store u_symbol_store (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_valid  (sym_wr_valid),
      .i_wr_slot   (sym_wr_slot),
      .i_wr_antenna(sym_wr_antenna),
      .i_wr_sc     (sym_wr_sc),
      .i_wr_data   (sym_wr_data),
      .i_rd_valid  (sym_rd_valid),
      .i_rd_slot   (sym_rd_slot),
      .i_rd_sc     (sym_rd_sc),
      .o_rd_data   (sym_rd_data)
  );

  typedef struct {
    int   slot;
    int   sc;
    int   cycle;
    logic valid;
  } sym_request_t;

  iq_t sym_mem[NUM_SLOTS][NUM_ANT][SC_WINDOW];
  bit sym_known[NUM_SLOTS][NUM_ANT][SC_WINDOW];
  int sym_write_cycle[NUM_SLOTS][NUM_ANT][SC_WINDOW];
  int sym_read_cycle[NUM_SLOTS][SC_WINDOW];
  iq_t [NUM_ANT-1:0] sym_expect[int];
  bit sym_check[int];
  int sym_checked = 0;
  int sym_after_write[6];
  int sym_before_write[5];
  int sym_reset_checks = 0;
  sym_request_t sym_reads[HISTORY];
  sym_request_t sym_writes[HISTORY];
  int sym_reset_slot;
  int sym_reset_pick;
  int sym_ignored_slot;
  int sym_ignored_pick;

  initial begin
    foreach (sym_write_cycle[s, a, p]) sym_write_cycle[s][a][p] = -100;
    foreach (sym_read_cycle[s, p]) sym_read_cycle[s][p] = -100;
  end

  function automatic int sc_pick(sc_t sc);
    return sc < sc_t'(SC_WINDOW / 2) ? int'(sc) : int'(sc) - (SC_MAX - SC_WINDOW);
  endfunction

  // the slot and subcarrier of a recent request, or a fresh one
  function automatic void sym_choose(input sym_request_t history[HISTORY], output int slot,
                                     output int pick);
    int age;
    age = $urandom_range(1, 5);
    if ($urandom_range(0, 2) != 0 && history[age].valid) begin
      slot = history[age].slot;
      pick = history[age].sc;
    end else begin
      slot = $urandom_range(0, NUM_SLOTS - 1);
      pick = $urandom_range(0, SC_WINDOW - 1);
    end
  endfunction

  initial begin
    int slot;
    int pick;
    @(posedge rst_n);

    // fill the window of every slot
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        for (int p = 0; p < SC_WINDOW; p++) begin
          @(negedge clk);
          sym_wr_valid = 1'b1;
          sym_wr_slot = slot_t'(s);
          sym_wr_antenna = ANT_W'(a);
          sym_wr_sc = window_sc(p);
          sym_wr_data = iq_t'($urandom);
        end
      end
    end

    // random reads and writes near each other, never of one slot in a cycle
    forever begin
      @(negedge clk);
      if (cycle >= CYCLES) begin
        sym_wr_valid = 1'b0;
        sym_rd_valid = 1'b0;
        break;
      end
      sym_rd_valid = $urandom_range(0, 3) != 0 || after_reset || after_reset_next;
      sym_choose(sym_writes, slot, pick);
      if (after_reset) begin
        slot = sym_ignored_slot;
        pick = sym_ignored_pick;
      end else if (after_reset_next) begin
        slot = sym_reset_slot;
        pick = sym_reset_pick;
      end
      sym_rd_slot = slot_t'(slot);
      sym_rd_sc = window_sc(pick);
      sym_wr_valid = $urandom_range(0, 2) != 0 || in_reset || before_reset;
      sym_choose(sym_reads, slot, pick);
      if (slot_t'(slot) == sym_rd_slot) slot = (slot + 1) % NUM_SLOTS;
      sym_wr_slot = slot_t'(slot);
      sym_wr_sc = window_sc(pick);
      sym_wr_antenna = ANT_W'($urandom_range(0, NUM_ANT - 1));
      sym_wr_data = iq_t'($urandom);
    end
  end

  always @(posedge clk) begin
    int slot;
    int pick;
    int antenna;
    iq_t [NUM_ANT-1:0] value;
    bit known;

    for (int age = HISTORY - 1; age > 0; age--) begin
      sym_reads[age]  <= sym_reads[age-1];
      sym_writes[age] <= sym_writes[age-1];
    end
    sym_reads[0]  <= '{slot: int'(sym_rd_slot), sc: sc_pick(sym_rd_sc), cycle: cycle, valid: unit_rst_n && sym_rd_valid};
    sym_writes[0] <= '{slot: int'(sym_wr_slot), sc: sc_pick(sym_wr_sc), cycle: cycle, valid: unit_rst_n && sym_wr_valid};

    // a read returns what was written before its cycle
    if (unit_rst_n && sym_rd_valid) begin
      slot = int'(sym_rd_slot);
      pick = sc_pick(sym_rd_sc);
      known = 1'b1;
      for (int a = 0; a < NUM_ANT; a++) begin
        value[a] = sym_mem[slot][a][pick];
        known &= sym_known[slot][a][pick];
      end
      sym_expect[cycle+SYMBOL_RD_LATENCY] = value;
      sym_check[cycle+SYMBOL_RD_LATENCY] = known;
      if (known) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          if (sym_write_cycle[slot][a][pick] >= cycle - 5)
            sym_after_write[cycle-sym_write_cycle[slot][a][pick]]++;
        end
        sym_read_cycle[slot][pick] = cycle;
      end
    end

    if (unit_rst_n && sym_wr_valid) begin
      slot = int'(sym_wr_slot);
      pick = sc_pick(sym_wr_sc);
      antenna = int'(sym_wr_antenna);
      if (sym_read_cycle[slot][pick] >= cycle - 4 && sym_read_cycle[slot][pick] < cycle)
        sym_before_write[cycle-sym_read_cycle[slot][pick]]++;
      sym_mem[slot][antenna][pick] = sym_wr_data;
      sym_known[slot][antenna][pick] = 1'b1;
      sym_write_cycle[slot][antenna][pick] = cycle;
      if (before_reset) begin
        sym_reset_slot = slot;
        sym_reset_pick = pick;
      end
    end
    if (!unit_rst_n && sym_wr_valid) begin
      sym_ignored_slot = int'(sym_wr_slot);
      sym_ignored_pick = sc_pick(sym_wr_sc);
    end
    if (unit_rst_n && sym_rd_valid && (after_reset || after_reset_next))
      sym_reset_checks++;
  end

  // returned data in the exact cycle, held in every other cycle
  iq_t [NUM_ANT-1:0] sym_last;
  bit sym_hold_armed = 1'b0;
  int sym_stale[$];

  always @(posedge clk) begin
    if (sym_expect.exists(cycle)) begin
      if (sym_check[cycle]) begin
        if (sym_rd_data !== sym_expect[cycle]) begin
          $display("symbol store: cycle %0d read data %h, expected %h", cycle, sym_rd_data,
                   sym_expect[cycle]);
          errors++;
        end
        sym_checked++;
      end
      sym_expect.delete(cycle);
      sym_check.delete(cycle);
      sym_last <= sym_rd_data;
      sym_hold_armed <= 1'b1;
    end else if (sym_hold_armed && sym_rd_data !== sym_last) begin
      $display("symbol store: cycle %0d output changed without a returning read", cycle);
      errors++;
    end

    // reads still in flight when reset is asserted return nothing
    if (!unit_rst_n) begin
      sym_stale.delete();
      foreach (sym_expect[when]) if (when > cycle) sym_stale.push_back(when);
      foreach (sym_stale[n]) begin
        sym_expect.delete(sym_stale[n]);
        sym_check.delete(sym_stale[n]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // soft store

  logic soft_wr_valid = 1'b0;
  logic soft_wr_ready;
  slot_t soft_wr_slot = '0;
  sc_t soft_wr_sc = '0;
  logic [LAYER_W-1:0] soft_wr_layer = '0;
  logic soft_wr_version = 1'b0;
  soft_value_t soft_wr_data = '0;
  logic soft_rd_valid = 1'b0;
  slot_t soft_rd_slot = '0;
  sc_t soft_rd_sc = '0;
  logic [NUM_LAYERS-1:0] soft_rd_version = '0;
  soft_value_t [NUM_LAYERS-1:0] soft_rd_data;

  bnc_soft_store u_soft_store (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_valid  (soft_wr_valid),
      .o_wr_ready  (soft_wr_ready),
      .i_wr_slot   (soft_wr_slot),
      .i_wr_sc     (soft_wr_sc),
      .i_wr_layer  (soft_wr_layer),
      .i_wr_version(soft_wr_version),
      .i_wr_data   (soft_wr_data),
      .i_rd_valid  (soft_rd_valid),
      .i_rd_slot   (soft_rd_slot),
      .i_rd_sc     (soft_rd_sc),
      .i_rd_version(soft_rd_version),
      .o_rd_data   (soft_rd_data)
  );

  soft_value_t soft_mem[NUM_LAYERS][2][NUM_SLOTS][SC_WINDOW];
  bit soft_known[NUM_LAYERS][2][NUM_SLOTS][SC_WINDOW];
  int soft_write_cycle[NUM_LAYERS][2][NUM_SLOTS][SC_WINDOW];
  int soft_read_cycle[NUM_LAYERS][2][NUM_SLOTS][SC_WINDOW];
  soft_value_t [NUM_LAYERS-1:0] soft_expect[int];
  logic [NUM_LAYERS-1:0] soft_check[int];
  int soft_checked = 0;
  int soft_after_write[6];
  int soft_before_write[5];
  int soft_waits = 0;
  int soft_reset_checks = 0;
  int soft_groups[NUM_LAYERS][8];

  int soft_reset_slot;
  int soft_reset_pick;
  int soft_reset_layer;
  int soft_reset_version;
  logic soft_wr_ready_taken = 1'b0;

  // writes accepted and not yet in their bank, oldest first
  typedef struct {
    int layer;
    int version;
    int slot;
    int pick;
  } soft_place_t;
  soft_place_t soft_queue[$];
  int soft_queue_peak = 0;
  int soft_read_cycle_writes = 0;

  initial begin
    foreach (soft_write_cycle[l, v, s, p]) soft_write_cycle[l][v][s][p] = -100;
    foreach (soft_read_cycle[l, v, s, p]) soft_read_cycle[l][v][s][p] = -100;
  end

  function automatic int soft_word(int version, int slot, int sc);
    return version * NUM_SLOTS * SC_MAX + slot * SC_MAX + sc;
  endfunction

  initial begin
    @(posedge rst_n);

    // fill both versions of the window in every slot and layer
    for (int v = 0; v < 2; v++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          for (int p = 0; p < SC_WINDOW; p++) begin
            @(negedge clk);
            soft_wr_valid = 1'b1;
            soft_wr_slot = slot_t'(s);
            soft_wr_sc = window_sc(p);
            soft_wr_layer = LAYER_W'(l);
            soft_wr_version = 1'(v);
            soft_wr_data = soft_value_t'($urandom);
          end
        end
      end
    end

    // writes are held until taken, reads come at random
    forever begin
      @(negedge clk);
      if (cycle >= CYCLES) begin
        soft_wr_valid = 1'b0;
        soft_rd_valid = 1'b0;
        break;
      end
      if (!soft_wr_valid || soft_wr_ready_taken) begin
        soft_wr_valid = $urandom_range(0, 2) != 0;
        soft_wr_slot = slot_t'($urandom_range(0, NUM_SLOTS - 1));
        soft_wr_sc = window_sc($urandom_range(0, SC_WINDOW - 1));
        soft_wr_layer = LAYER_W'($urandom_range(0, NUM_LAYERS - 1));
        soft_wr_version = 1'($urandom_range(0, 1));
        soft_wr_data = soft_value_t'($urandom);
      end
      soft_rd_valid = $urandom_range(0, 2) == 0 || after_reset;
      soft_rd_version = NUM_LAYERS'($urandom);
      if (after_reset) begin
        soft_rd_slot = slot_t'(soft_reset_slot);
        soft_rd_sc = window_sc(soft_reset_pick);
        soft_rd_version[soft_reset_layer] = 1'(soft_reset_version);
      end else if ($urandom_range(0, 1) == 0) begin
        soft_rd_slot = soft_wr_slot;
        soft_rd_sc = soft_wr_sc;
      end else begin
        soft_rd_slot = slot_t'($urandom_range(0, NUM_SLOTS - 1));
        soft_rd_sc = window_sc($urandom_range(0, SC_WINDOW - 1));
      end
    end
  end

  always @(posedge clk) begin
    int slot;
    int pick;
    int layer;
    int version;
    soft_value_t [NUM_LAYERS-1:0] value;
    logic [NUM_LAYERS-1:0] known;

    soft_wr_ready_taken <= soft_wr_valid && soft_wr_ready;
    if (!unit_rst_n && soft_wr_ready) begin
      $display("soft store: cycle %0d write ready in reset", cycle);
      errors++;
    end
    if (unit_rst_n && soft_wr_ready != (soft_queue.size() < 2)) begin
      $display("soft store: cycle %0d write ready %0d with %0d writes waiting", cycle,
               soft_wr_ready, soft_queue.size());
      errors++;
    end
    if (unit_rst_n && soft_wr_valid && !soft_wr_ready) soft_waits++;
    if (unit_rst_n && soft_wr_valid && soft_wr_ready && soft_rd_valid) soft_read_cycle_writes++;

    // reset drops the writes still waiting, and their words are no longer known
    if (!unit_rst_n) begin
      foreach (soft_queue[n]) begin
        soft_place_t place;
        place = soft_queue[n];
        soft_known[place.layer][place.version][place.slot][place.pick] = 1'b0;
      end
      soft_queue.delete();
    end else if (soft_queue.size() != 0 && !soft_rd_valid) begin
      soft_reset_slot = soft_queue[0].slot;
      soft_reset_pick = soft_queue[0].pick;
      soft_reset_layer = soft_queue[0].layer;
      soft_reset_version = soft_queue[0].version;
      void'(soft_queue.pop_front());
    end

    if (unit_rst_n && soft_rd_valid) begin
      slot = int'(soft_rd_slot);
      pick = sc_pick(soft_rd_sc);
      for (int l = 0; l < NUM_LAYERS; l++) begin
        version = int'(soft_rd_version[l]);
        value[l] = soft_mem[l][version][slot][pick];
        known[l] = soft_known[l][version][slot][pick];
        if (known[l]) begin
          if (soft_write_cycle[l][version][slot][pick] >= cycle - 5)
            soft_after_write[cycle-soft_write_cycle[l][version][slot][pick]]++;
          soft_read_cycle[l][version][slot][pick] = cycle;
          soft_groups[l][soft_word(version, slot, int'(soft_rd_sc))/8192]++;
        end
      end
      soft_expect[cycle+SOFT_RD_LATENCY] = value;
      soft_check[cycle+SOFT_RD_LATENCY]  = known;
    end

    if (unit_rst_n && soft_wr_valid && soft_wr_ready) begin
      slot = int'(soft_wr_slot);
      pick = sc_pick(soft_wr_sc);
      layer = int'(soft_wr_layer);
      version = int'(soft_wr_version);
      if (soft_read_cycle[layer][version][slot][pick] >= cycle - 4 &&
          soft_read_cycle[layer][version][slot][pick] < cycle)
        soft_before_write[cycle-soft_read_cycle[layer][version][slot][pick]]++;
      soft_mem[layer][version][slot][pick] = soft_wr_data;
      soft_known[layer][version][slot][pick] = 1'b1;
      soft_write_cycle[layer][version][slot][pick] = cycle;
      soft_queue.push_back('{layer: layer, version: version, slot: slot, pick: pick});
      if (soft_queue.size() > soft_queue_peak) soft_queue_peak = soft_queue.size();
    end
    if (unit_rst_n && soft_rd_valid && after_reset &&
        soft_known[soft_reset_layer][soft_reset_version][soft_reset_slot][soft_reset_pick])
      soft_reset_checks++;
  end

  soft_value_t [NUM_LAYERS-1:0] soft_last;
  bit soft_hold_armed = 1'b0;
  int soft_stale[$];

  always @(posedge clk) begin
    if (soft_expect.exists(cycle)) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (soft_check[cycle][l]) begin
          if (soft_rd_data[l] !== soft_expect[cycle][l]) begin
            $display("soft store: cycle %0d layer %0d read data %h, expected %h", cycle, l,
                     soft_rd_data[l], soft_expect[cycle][l]);
            errors++;
          end
          soft_checked++;
        end
      end
      soft_expect.delete(cycle);
      soft_check.delete(cycle);
      soft_last <= soft_rd_data;
      soft_hold_armed <= 1'b1;
    end else if (soft_hold_armed && soft_rd_data !== soft_last) begin
      $display("soft store: cycle %0d output changed without a returning read", cycle);
      errors++;
    end

    // reads still in flight when reset is asserted return nothing
    if (!unit_rst_n) begin
      soft_stale.delete();
      foreach (soft_expect[when]) if (when > cycle) soft_stale.push_back(when);
      foreach (soft_stale[n]) begin
        soft_expect.delete(soft_stale[n]);
        soft_check.delete(soft_stale[n]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // weight ring

  logic weight_wr_valid = 1'b0;
  logic weight_wr_ready;
  weight_tag_t weight_wr_tag = '0;
  weight_entry_t weight_wr_data = '0;
  logic weight_rd_valid = 1'b0;
  ring_addr_t weight_rd_entry = '0;
  weight_entry_t weight_rd_data;
  weight_progress_t weight_progress;
  logic weight_release = 1'b0;

  bnc_weight_ring u_weight_ring (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wr_valid (weight_wr_valid),
      .o_wr_ready (weight_wr_ready),
      .i_wr_tag   (weight_wr_tag),
      .i_wr_data  (weight_wr_data),
      .i_rd_valid (weight_rd_valid),
      .i_rd_entry (weight_rd_entry),
      .o_rd_data  (weight_rd_data),
      .o_progress (weight_progress),
      .i_release  (weight_release)
  );

  weight_entry_t weight_mem[RING_ENTRIES];
  bit weight_known[RING_ENTRIES];
  weight_entry_t weight_pending[$];
  int weight_pending_entry[$];
  int weight_pointer = 0;
  weight_entry_t weight_expect[int];
  bit weight_check[int];
  int weight_checked = 0;
  int weight_first_cycle_reads = 0;
  int weight_pending_reads = 0;
  int weight_slow_commits = 0;
  int weight_pending_cycle[$];
  int weight_pending_frame[$];
  int weight_pending_sc[$];
  sc_t weight_written_before = '0;
  int weight_wraps = 0;
  int weight_frames_written = 0;
  int weight_frames_released = 0;
  int weight_handshake_cycle = -1;
  bit [1:0] weight_banks_read = '0;

  function automatic int ring_entry(int base, int offset);
    return (base + offset) % RING_ENTRIES;
  endfunction

  // a reset that falls in a gap between entries also ends the frame
  int weight_resets = 0;

  always @(posedge clk) begin
    if (!unit_rst_n) weight_resets <= weight_resets + 1;
  end

  // frames of random size, released once three are resident, a new frame after reset
  initial begin
    int size;
    int resets;
    bit aborted;
    frame_id_t frame;
    frame = '0;
    @(posedge rst_n);
    while (cycle < CYCLES) begin
      size = $urandom_range(1, 400);
      aborted = 1'b0;
      resets = weight_resets;
      for (int k = 0; k < size && !aborted; k++) begin
        @(negedge clk);
        while ($urandom_range(0, 3) == 0) begin
          weight_wr_valid = 1'b0;
          @(negedge clk);
        end
        if (weight_resets != resets || !unit_rst_n) begin
          aborted = 1'b1;
          break;
        end
        weight_wr_valid = 1'b1;
        weight_wr_tag = '{frame_id: frame, sc: sc_t'(k), first: k == 0, last: k == size - 1};
        weight_wr_data = random_entry();
        forever begin
          @(posedge clk);
          if (!unit_rst_n) begin
            aborted = 1'b1;
            break;
          end
          if (weight_wr_ready) break;
        end
      end
      @(negedge clk);
      weight_wr_valid = 1'b0;
      if (aborted) wait (unit_rst_n);
      frame++;
    end
  end

  int weight_resident = 0;

  always @(negedge clk) begin
    weight_release = unit_rst_n && weight_resident > 3 && $urandom_range(0, 50) == 0;
  end

  // reads of the newest reported entry, of the entry on its way, and at random
  always @(negedge clk) begin
    int choice;
    int entry;
    choice = $urandom_range(0, 5);
    weight_rd_valid = (cycle < CYCLES && $urandom_range(0, 2) != 0) || after_reset;
    if (choice <= 1 && weight_progress.valid && weight_progress.written != '0) begin
      entry = ring_entry(int'(weight_progress.base), int'(weight_progress.written) - 1);
    end else if (choice == 2 && weight_pending_entry.size() != 0) begin
      entry = weight_pending_entry[0];
    end else if (choice == 3 && weight_pending_entry.size() != 0) begin
      entry = weight_pending_entry[0] ^ 1;
    end else begin
      entry = $urandom_range(0, RING_ENTRIES - 1);
    end
    weight_rd_entry = ring_addr_t'(entry);
  end

  always @(posedge clk) begin
    int entry;
    int reported;

    if (!unit_rst_n) begin
      // a handshake whose entry was not reported may or may not have reached the RAM
      foreach (weight_pending_entry[n]) weight_known[weight_pending_entry[n]] = 1'b0;
      weight_pending.delete();
      weight_pending_entry.delete();
      weight_pending_cycle.delete();
      weight_pending_frame.delete();
      weight_pending_sc.delete();
      weight_pointer = 0;
      weight_resident <= 0;
      weight_handshake_cycle = -1;
    end else begin
      // entries reported in this cycle are visible to a read of this cycle
      if (weight_progress.valid) begin
        reported = int'(weight_progress.written);
        while (weight_pending.size() != 0 && (weight_pending_frame[0] < int'(weight_progress.frame_id) ||
               (weight_pending_frame[0] == int'(weight_progress.frame_id) &&
                weight_pending_sc[0] < reported))) begin
          void'(weight_pending_frame.pop_front());
          void'(weight_pending_sc.pop_front());
          entry = weight_pending_entry.pop_front();
          if (cycle - weight_pending_cycle[0] > 2) weight_slow_commits++;
          if (cycle - weight_pending_cycle.pop_front() < 2) begin
            $display("weight ring: cycle %0d entry %0d reported before its commit", cycle, entry);
            errors++;
          end
          weight_mem[entry] = weight_pending.pop_front();
          weight_known[entry] = 1'b1;
        end
      end

      if (weight_rd_valid) begin
        entry = int'(weight_rd_entry);
        weight_expect[cycle+WEIGHT_RD_LATENCY] = weight_mem[entry];
        weight_check[cycle+WEIGHT_RD_LATENCY]  = weight_known[entry];
        weight_banks_read[entry%2] = 1'b1;
        if (weight_progress.valid && weight_progress.written != '0 &&
            entry == ring_entry(int'(weight_progress.base), int'(weight_progress.written) - 1) &&
            weight_written_before != weight_progress.written)
          weight_first_cycle_reads++;
        if (weight_pending_entry.size() != 0 && entry == weight_pending_entry[0] &&
            weight_known[entry])
          weight_pending_reads++;
      end

      if (weight_wr_valid && weight_wr_ready) begin
        if (weight_wr_tag.first) begin
          weight_resident <= weight_resident + 1 - int'(weight_release);
          weight_frames_written++;
        end else begin
          weight_resident <= weight_resident - int'(weight_release);
        end
        entry = ring_entry(weight_pointer, 0);
        if (weight_known[entry]) weight_wraps++;
        weight_pending.push_back(weight_wr_data);
        weight_pending_entry.push_back(entry);
        weight_pending_cycle.push_back(cycle);
        weight_pending_frame.push_back(int'(weight_wr_tag.frame_id));
        weight_pending_sc.push_back(int'(weight_wr_tag.sc));
        weight_pointer = ring_entry(weight_pointer, 1);
        weight_handshake_cycle = cycle;
      end else begin
        weight_resident <= weight_resident - int'(weight_release);
      end
      if (weight_release) weight_frames_released++;
      weight_written_before <= weight_progress.written;

    end
  end

  weight_entry_t weight_last;
  bit weight_hold_armed = 1'b0;
  int weight_stale[$];

  always @(posedge clk) begin
    if (weight_expect.exists(cycle)) begin
      if (weight_check[cycle]) begin
        if (weight_rd_data !== weight_expect[cycle]) begin
          $display("weight ring: cycle %0d read data differs from the entry expected", cycle);
          errors++;
        end
        weight_checked++;
      end
      weight_expect.delete(cycle);
      weight_check.delete(cycle);
      weight_last <= weight_rd_data;
      weight_hold_armed <= 1'b1;
    end else if (weight_hold_armed && weight_rd_data !== weight_last) begin
      $display("weight ring: cycle %0d output changed without a returning read", cycle);
      errors++;
    end

    // reads still in flight when reset is asserted return nothing
    if (!unit_rst_n) begin
      weight_stale.delete();
      foreach (weight_expect[when]) if (when > cycle) weight_stale.push_back(when);
      foreach (weight_stale[n]) begin
        weight_expect.delete(weight_stale[n]);
        weight_check.delete(weight_stale[n]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // reset checks and result

  initial begin
    wait (cycle == RESET_AT + RESET_CYCLES + 40);
    if (errors != 0) $fatal(1, "%0d errors", errors);
  end

  final begin
    if (cycle < CYCLES) $display("ended early at cycle %0d", cycle);
  end

  initial begin
    wait (cycle == CYCLES + 20);
    $display("symbol store: %0d reads checked, after a write at distance 1 to 5: %0d %0d %0d %0d %0d, before a write at distance 1 to 4: %0d %0d %0d %0d",
             sym_checked, sym_after_write[1], sym_after_write[2], sym_after_write[3],
             sym_after_write[4], sym_after_write[5], sym_before_write[1], sym_before_write[2],
             sym_before_write[3], sym_before_write[4]);
    $display("soft store: %0d words checked, after a write at distance 1 to 5: %0d %0d %0d %0d %0d, before a write at distance 1 to 4: %0d %0d %0d %0d, %0d write waits",
             soft_checked, soft_after_write[1], soft_after_write[2], soft_after_write[3],
             soft_after_write[4], soft_after_write[5], soft_before_write[1],
             soft_before_write[2], soft_before_write[3], soft_before_write[4], soft_waits);
    $display("soft store: %0d writes taken in a read cycle, up to %0d writes waiting",
             soft_read_cycle_writes, soft_queue_peak);
    $display("weight ring: %0d reads checked, %0d in the cycle of their report, %0d of the entry on its way, %0d commits held by a read, %0d entries rewritten, %0d frames written, %0d released",
             weight_checked, weight_first_cycle_reads, weight_pending_reads, weight_slow_commits,
             weight_wraps, weight_frames_written, weight_frames_released);
    $display("reset: %0d symbol and %0d soft reads of the writes around reset checked",
             sym_reset_checks, soft_reset_checks);
    for (int d = 1; d <= 5; d++) begin
      if (sym_after_write[d] == 0 || soft_after_write[d] == 0)
        $fatal(1, "no read at distance %0d after a write", d);
    end
    for (int d = 1; d <= 3; d++) begin
      if (sym_before_write[d] == 0 || soft_before_write[d] == 0)
        $fatal(1, "no write at distance %0d after a read", d);
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int g = 0; g < 7; g++) begin
        if (soft_groups[l][g] == 0) $fatal(1, "soft store: layer %0d group %0d never read", l, g);
      end
    end
    if (sym_reset_checks != 4 || soft_reset_checks != 2) $fatal(1, "reset cases not reached");
    if (soft_read_cycle_writes == 0 || soft_queue_peak != 2 || soft_waits == 0)
      $fatal(1, "soft store queue cases not reached");
    if (weight_first_cycle_reads == 0 || weight_pending_reads == 0 || weight_wraps == 0 ||
        weight_slow_commits == 0 || weight_banks_read != 2'b11)
      $fatal(1, "weight ring cases not reached");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
