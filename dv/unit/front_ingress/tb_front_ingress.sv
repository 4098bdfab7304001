module tb_front_ingress;
  import bnc_pkg::*;

  localparam int WATCHDOG_CYCLES = 600000;
  localparam int MAX_FRAME_IDS = 256;

  typedef struct {
    int kind;
    int frame_id;
    int symbol;
    int slot;
    bit optional;
  } event_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic unit_rst_n;
  logic port_rst_n;
  int   cycle = 0;

  always #1 clk = ~clk;

  // Every unit registers its reset, and o_ant_tready also drops with rst_n
  // itself.
  always @(posedge clk) unit_rst_n <= rst_n;

  assign port_rst_n = rst_n && unit_rst_n;

  // antenna streams
  logic [NUM_ANT-1:0] tvalid;
  logic [NUM_ANT-1:0][31:0] tdata;
  logic [NUM_ANT-1:0] tuser;
  logic [NUM_ANT-1:0] tready;
  logic [NUM_ANT-1:0] busy;
  logic [NUM_ANT-1:0] done;
  logic [NUM_ANT-1:0][31:0] offered;
  logic [NUM_ANT-1:0][31:0] lost;

  bnc_ant_driver #(
      .SEED  (11),
      .PERIOD(4),
      .JITTER(2)
  ) u_ant0 (
      .i_clk          (clk),
      .i_tready       (tready[0]),
      .o_tvalid       (tvalid[0]),
      .o_tdata        (tdata[0]),
      .o_tuser        (tuser[0]),
      .o_busy         (busy[0]),
      .o_done         (done[0]),
      .o_offered_count(offered[0]),
      .o_lost_count   (lost[0])
  );

  bnc_ant_driver #(
      .SEED  (12),
      .PERIOD(4),
      .JITTER(2)
  ) u_ant1 (
      .i_clk          (clk),
      .i_tready       (tready[1]),
      .o_tvalid       (tvalid[1]),
      .o_tdata        (tdata[1]),
      .o_tuser        (tuser[1]),
      .o_busy         (busy[1]),
      .o_done         (done[1]),
      .o_offered_count(offered[1]),
      .o_lost_count   (lost[1])
  );

  bnc_ant_driver #(
      .SEED  (13),
      .PERIOD(4),
      .JITTER(2)
  ) u_ant2 (
      .i_clk          (clk),
      .i_tready       (tready[2]),
      .o_tvalid       (tvalid[2]),
      .o_tdata        (tdata[2]),
      .o_tuser        (tuser[2]),
      .o_busy         (busy[2]),
      .o_done         (done[2]),
      .o_offered_count(offered[2]),
      .o_lost_count   (lost[2])
  );

  bnc_ant_driver #(
      .SEED  (14),
      .PERIOD(4),
      .JITTER(2)
  ) u_ant3 (
      .i_clk          (clk),
      .i_tready       (tready[3]),
      .o_tvalid       (tvalid[3]),
      .o_tdata        (tdata[3]),
      .o_tuser        (tuser[3]),
      .o_busy         (busy[3]),
      .o_done         (done[3]),
      .o_offered_count(offered[3]),
      .o_lost_count   (lost[3])
  );

  // device under test
  logic armed_valid;
  frame_cfg_t armed_cfg;
  logic start_room;
  logic armed_take;
  frame_event_t frame_event;
  logic pilot_valid;
  logic [ANT_W-1:0] pilot_antenna;
  sc_t pilot_sc;
  iq_t pilot_data;
  logic pilot_last;
  frame_cfg_t pilot_cfg;
  logic store_valid;
  slot_t store_slot;
  slot_mark_t [NUM_SLOTS-1:0] slot_marks;
  logic [ANT_W-1:0] store_antenna;
  sc_t store_sc;
  iq_t store_data;
  logic rd_valid;
  slot_t rd_slot;
  sc_t rd_sc;
  iq_t [NUM_ANT-1:0] rd_data;

  bnc_ingress u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_enable       (1'b1),
      .i_ant_tvalid   (tvalid),
      .i_ant_tdata    (tdata),
      .i_ant_tuser    (tuser),
      .o_ant_tready   (tready),
      .i_armed_valid  (armed_valid),
      .i_armed_cfg    (armed_cfg),
      .i_start_room   (start_room),
      .o_armed_take   (armed_take),
      .o_event        (frame_event),
      .o_pilot_valid  (pilot_valid),
      .o_pilot_antenna(pilot_antenna),
      .o_pilot_sc     (pilot_sc),
      .o_pilot_data   (pilot_data),
      .o_pilot_last   (pilot_last),
      .o_pilot_cfg    (pilot_cfg),
      .o_store_valid  (store_valid),
      .o_store_slot   (store_slot),
      .o_store_antenna(store_antenna),
      .o_store_sc     (store_sc),
      .o_store_data   (store_data),
      .o_slot_marks   (slot_marks)
  );

  bnc_symbol_store u_store (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_valid  (store_valid),
      .i_wr_slot   (store_slot),
      .i_wr_antenna(store_antenna),
      .i_wr_sc     (store_sc),
      .i_wr_data   (store_data),
      .i_rd_valid  (rd_valid),
      .i_rd_slot   (rd_slot),
      .i_rd_sc     (rd_sc),
      .o_rd_data   (rd_data)
  );

  // channel estimator and channel ring
  job_alloc_t [NUM_JOBS-1:0] jobs;
  logic [bnc_front_pkg::CHEST_LANES-1:0] chan_wr_valid;
  ring_addr_t [bnc_front_pkg::CHEST_LANES-1:0] chan_wr_entry;
  logic [bnc_front_pkg::CHEST_LANES-1:0][ANT_W-1:0] chan_wr_antenna;
  chan_t [bnc_front_pkg::CHEST_LANES-1:0][NUM_LAYERS-1:0] chan_wr_data;
  chan_frame_t chan_frame;
  logic chan_release;
  logic chan_rd_valid;
  ring_addr_t chan_rd_entry;
  chan_entry_t chan_rd_data;
  logic noise_wr_valid;
  ring_addr_t noise_wr_entry;
  logic [NOISE_VAR_W-1:0] noise_wr_data;
  logic [NOISE_VAR_W-1:0] chan_rd_noise_var;

  assign jobs = '0;

  bnc_chest u_chest (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_jobs           (jobs),
      .i_pilot_valid    (pilot_valid),
      .i_pilot_antenna  (pilot_antenna),
      .i_pilot_sc       (pilot_sc),
      .i_pilot_data     (pilot_data),
      .i_pilot_last     (pilot_last),
      .i_pilot_cfg      (pilot_cfg),
      .o_chan_wr_valid  (chan_wr_valid),
      .o_chan_wr_entry  (chan_wr_entry),
      .o_chan_wr_antenna(chan_wr_antenna),
      .o_chan_wr_data   (chan_wr_data),
      .o_noise_wr_valid (noise_wr_valid),
      .o_noise_wr_entry (noise_wr_entry),
      .o_noise_wr_data  (noise_wr_data),
      .o_chan_frame     (chan_frame),
      .i_chan_release   (chan_release)
  );

  bnc_channel_ring u_ring (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_wr_valid      (chan_wr_valid),
      .i_wr_entry      (chan_wr_entry),
      .i_wr_antenna    (chan_wr_antenna),
      .i_wr_data       (chan_wr_data),
      .i_noise_wr_valid(noise_wr_valid),
      .i_noise_wr_entry(noise_wr_entry),
      .i_noise_wr_data (noise_wr_data),
      .i_rd_valid      (chan_rd_valid),
      .i_rd_entry      (chan_rd_entry),
      .o_rd_data       (chan_rd_data),
      .o_rd_noise_var  (chan_rd_noise_var)
  );

  assign chan_rd_valid = 1'b0;
  assign chan_rd_entry = '0;

  // expected values of the running phase
  string outdir;
  int phase;
  frame_cfg_t starts[$];
  bit start_armed[$];
  bit start_refused[$];
  int refused_starts;
  event_t events_in[$];
  event_t events_out[$];
  int spectra_re[$];
  int spectra_im[$];
  int data_symbols;
  int pilot_count;
  int reset_sample;
  int pilot_base;
  bit first_after_reset;
  int chan_ids[$];
  int chan_k[$];
  int chan_base[$];
  longint chan_noise[$];
  bit chan_optional[$];
  int chan_re[$];
  int chan_im[$];
  int annot_frame[$];
  int annot_symbol[$];
  bit annot_body[$];
  int start_index;
  int drops[MAX_FRAME_IDS][SYMBOLS_MAX+1];
  int sample_index[NUM_ANT];

  function automatic void load_phase(input int index);
    int file;
    int count;
    string line;
    frame_cfg_t cfg;
    event_t entry;
    int f[9];
    int re;
    int im;
    starts.delete();
    start_armed.delete();
    start_refused.delete();
    events_in.delete();
    events_out.delete();
    spectra_re.delete();
    spectra_im.delete();
    annot_frame.delete();
    annot_symbol.delete();
    annot_body.delete();
    file = $fopen($sformatf("%s/starts_p%0d.txt", outdir, index), "r");
    if (file == 0) $fatal(1, "no starts file");
    while ($fgets(
        line, file
    ) != 0) begin
      cfg = '0;
      if (line.substr(0, 3) == "none") begin
        starts.push_back(cfg);
        start_armed.push_back(1'b0);
        start_refused.push_back(1'b0);
      end else begin
        start_refused.push_back(line.substr(0, 6) == "refused");
        if (line.substr(0, 6) == "refused") line = line.substr(8, line.len() - 1);
        count = $sscanf(line, "%d %d %d %d %d %d %d %d %d", f[0], f[1], f[2], f[3], f[4], f[5],
                        f[6], f[7], f[8]);
        if (count != 9) $fatal(1, "bad start line %s", line);
        cfg.frame_id = FRAME_ID_W'(f[0]);
        cfg.fft_size = fft_size_e'(f[1]);
        cfg.cp_len = 10'(f[2]);
        cfg.num_symbols = SYMBOL_W'(f[3]);
        cfg.num_sc = SC_W'(f[4]);
        cfg.num_layers = 3'(f[5]);
        cfg.zc_length = SC_W'(f[6]);
        cfg.zc_root = SC_W'(f[7]);
        cfg.tap_window = 10'(f[8]);
        starts.push_back(cfg);
        start_armed.push_back(1'b1);
      end
    end
    $fclose(file);
    file = $fopen($sformatf("%s/events_in_p%0d.txt", outdir, index), "r");
    while ($fscanf(
        file, "%d %d %d\n", entry.kind, entry.frame_id, entry.symbol
    ) == 3) begin
      entry.slot = 0;
      entry.optional = 0;
      events_in.push_back(entry);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/events_out_p%0d.txt", outdir, index), "r");
    while ($fscanf(
        file, "%d %d %d %d %d\n", entry.kind, entry.frame_id, entry.symbol, entry.slot, f[0]
    ) == 5) begin
      entry.optional = f[0] != 0;
      events_out.push_back(entry);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/spectra_p%0d.txt", outdir, index), "r");
    while ($fscanf(
        file, "%d %d\n", re, im
    ) == 2) begin
      spectra_re.push_back(re);
      spectra_im.push_back(im);
    end
    $fclose(file);
    file  = $fopen($sformatf("%s/counts_p%0d.txt", outdir, index), "r");
    count = $fscanf(file, "%d %d %d %d\n", data_symbols, pilot_count, reset_sample, pilot_base);
    $fclose(file);
    chan_ids.delete();
    chan_k.delete();
    chan_base.delete();
    chan_noise.delete();
    chan_optional.delete();
    chan_re.delete();
    chan_im.delete();
    file = $fopen($sformatf("%s/chan_frames_p%0d.txt", outdir, index), "r");
    while ($fscanf(
        file, "%d %d %d %d %d\n", f[0], f[1], f[2], f[3], f[4]
    ) == 5) begin
      chan_ids.push_back(f[0]);
      chan_k.push_back(f[1]);
      chan_base.push_back(f[2]);
      chan_noise.push_back(longint'(unsigned'(f[3])));
      chan_optional.push_back(f[4] != 0);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/chan_values_p%0d.txt", outdir, index), "r");
    while ($fscanf(
        file, "%d %d\n", re, im
    ) == 2) begin
      chan_re.push_back(re);
      chan_im.push_back(im);
    end
    $fclose(file);
    chan_index = 0;
    chan_offset = 0;
    file = $fopen($sformatf("%s/annot_p%0d.txt", outdir, index), "r");
    while ($fscanf(
        file, "%d %d %d\n", f[0], f[1], f[2]
    ) == 3) begin
      annot_frame.push_back(f[0]);
      annot_symbol.push_back(f[1]);
      annot_body.push_back(f[2] != 0);
    end
    $fclose(file);
    start_index = 0;
    for (int i = 0; i < MAX_FRAME_IDS; i++) begin
      for (int j = 0; j <= SYMBOLS_MAX; j++) begin
        drops[i][j] = 0;
      end
    end
    for (int a = 0; a < NUM_ANT; a++) sample_index[a] = 0;
  endfunction

  // Arming: one configuration per frame start, none for a dropped frame. Record
  // room is shown for a refused start everywhere but in its TUSER cycles, and
  // for a taken start only in them, so the ingress must decide in that cycle.
  always_comb begin
    armed_valid = 1'b0;
    armed_cfg   = '0;
    start_room  = 1'b1;
    if (start_index < starts.size()) begin
      armed_valid = start_armed[start_index];
      armed_cfg   = starts[start_index];
      start_room  = start_refused[start_index] ? !(|(tvalid & tuser)) : (|(tvalid & tuser));
    end
  end

  // dropped samples, counted from o_ant_tready at every offered sample
  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        if (tvalid[a]) begin
          if (sample_index[a] >= annot_frame.size())
            $fatal(1, "antenna %0d offered more samples than planned", a);
          if (!tready[a] && annot_body[sample_index[a]]) begin
            drops[annot_frame[sample_index[a]]][annot_symbol[sample_index[a]]]++;
          end
          sample_index[a]++;
        end
      end
    end
  end

  // channel ring writes, checked at each frame report, and latency figures
  int chan_shadow_re[RING_ENTRIES][NUM_ANT][NUM_LAYERS];
  int chan_shadow_im[RING_ENTRIES][NUM_ANT][NUM_LAYERS];
  int chan_shadow_count[RING_ENTRIES][NUM_ANT];
  int chan_index;
  int chan_offset;
  int chan_checked;
  int pilot_in_cycle[MAX_FRAME_IDS];
  int pilot_out_cycle[MAX_FRAME_IDS];
  int chan_write_cycle;

  always @(posedge clk) begin
    for (int lane = 0; lane < bnc_front_pkg::CHEST_LANES; lane++) begin
      if (rst_n && chan_wr_valid[lane]) begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          chan_shadow_re[chan_wr_entry[lane]][chan_wr_antenna[lane]][layer] = chan_wr_data[lane][layer].re;
          chan_shadow_im[chan_wr_entry[lane]][chan_wr_antenna[lane]][layer] = chan_wr_data[lane][layer].im;
        end
        chan_shadow_count[chan_wr_entry[lane]][chan_wr_antenna[lane]]++;
        chan_write_cycle = cycle;
      end
    end
    if (rst_n && tvalid[NUM_ANT-1] && sample_index[NUM_ANT-1] < annot_frame.size() &&
        annot_symbol[sample_index[NUM_ANT-1]] == 0 && annot_body[sample_index[NUM_ANT-1]]) begin
      pilot_in_cycle[annot_frame[sample_index[NUM_ANT-1]]] = cycle;
    end
    if (rst_n && pilot_valid && pilot_last && pilot_antenna == ANT_W'(NUM_ANT - 1)) begin
      pilot_out_cycle[pilot_cfg.frame_id] = cycle;
    end
  end

  always @(posedge clk) begin
    int k_count;
    int entry;
    int id;
    chan_release <= 1'b0;
    if (rst_n && chan_frame.valid) begin
      if (chan_index >= chan_ids.size()) $fatal(1, "unexpected channel report");
      id = int'(chan_frame.cfg.frame_id);
      if (id != chan_ids[chan_index] || chan_frame.lost || int'(chan_frame.base) != chan_base[chan_index]) begin
        $fatal(1, "channel report frame %0d base %0d lost %0d, expected frame %0d base %0d", id,
               chan_frame.base, chan_frame.lost, chan_ids[chan_index], chan_base[chan_index]);
      end
      k_count = chan_k[chan_index];
      if (drops[id][0] == 0) begin
        if (longint'(chan_frame.noise_var) != chan_noise[chan_index]) begin
          $fatal(1, "frame %0d noise_var %0d, expected %0d", id, chan_frame.noise_var,
                 chan_noise[chan_index]);
        end
        for (int a = 0; a < NUM_ANT; a++) begin
          for (int layer = 0; layer < NUM_LAYERS; layer++) begin
            for (int k = 0; k < k_count; k++) begin
              entry = (chan_base[chan_index] + k) % RING_ENTRIES;
              if (chan_shadow_re[entry][a][layer] != chan_re[chan_offset+(a*NUM_LAYERS+layer)*k_count+k] ||
                  chan_shadow_im[entry][a][layer] != chan_im[chan_offset+(a*NUM_LAYERS+layer)*k_count+k]) begin
                $fatal(
                    1,
                    "frame %0d channel antenna %0d layer %0d k %0d: got (%0d, %0d) expected (%0d, %0d)",
                    id, a, layer, k, chan_shadow_re[entry][a][layer],
                    chan_shadow_im[entry][a][layer],
                    chan_re[chan_offset+(a*NUM_LAYERS+layer)*k_count+k],
                    chan_im[chan_offset+(a*NUM_LAYERS+layer)*k_count+k]);
              end
              chan_checked++;
            end
          end
        end
      end
      for (int a = 0; a < NUM_ANT; a++) begin
        for (int k = 0; k < k_count; k++) begin
          entry = (chan_base[chan_index] + k) % RING_ENTRIES;
          if (chan_shadow_count[entry][a] != 1)
            $fatal(
                1,
                "frame %0d entry %0d antenna %0d written %0d times",
                id,
                entry,
                a,
                chan_shadow_count[entry][a]
            );
          chan_shadow_count[entry][a] = 0;
        end
      end
      $display(
          "[%0d] channel of frame %0d checked; last pilot sample in to last entry stored %0d cycles, pilot spectrum out to last entry %0d cycles",
          cycle, id, chan_write_cycle - pilot_in_cycle[id], chan_write_cycle - pilot_out_cycle[id]);
      chan_offset += NUM_ANT * NUM_LAYERS * k_count;
      chan_index++;
      chan_release <= 1'b1;
    end
  end

  // ring writes of the running data symbols, by slot
  int written_re[NUM_SLOTS][NUM_ANT][SC_MAX];
  int written_im[NUM_SLOTS][NUM_ANT][SC_MAX];
  int written_count[NUM_SLOTS][NUM_ANT][SC_MAX];

  always @(posedge clk) begin
    if (rst_n && store_valid) begin
      written_re[store_slot][store_antenna][store_sc] = store_data.re;
      written_im[store_slot][store_antenna][store_sc] = store_data.im;
      written_count[store_slot][store_antenna][store_sc]++;
    end
  end

  // Data-slot marks. The testbench numbers the data symbols by their store writes: a write
  // to another slot than the last one starts the next symbol. Every write must find its slot
  // marked under write with that number, in its own cycle and the one before.
  int mark_number;
  int mark_last_slot;
  int mark_writes;
  int mark_symbols;
  int slot_number[NUM_SLOTS];
  int reset_edges;
  logic [NUM_SLOTS-1:0] writing_before;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      mark_number = -1;
      mark_last_slot = -1;
      // the unit's reset clears the marks at its first edge
      if (slot_marks != '0 && reset_edges > 0) $fatal(1, "slot marks not cleared in reset");
      reset_edges++;
    end else if (store_valid) begin
      if (int'(store_slot) != mark_last_slot) begin
        mark_number++;
        mark_last_slot = int'(store_slot);
        mark_symbols++;
      end
      if (!slot_marks[store_slot].writing || !writing_before[store_slot] ||
          int'(slot_marks[store_slot].number) != (mark_number & 16'hFFFF)) begin
        $fatal(1, "store write to slot %0d finds mark %p (before: %0d), want symbol %0d",
               store_slot, slot_marks[store_slot], writing_before[store_slot], mark_number);
      end
      slot_number[store_slot] = mark_number;
      mark_writes++;
    end
    if (unit_rst_n) reset_edges = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) writing_before[slot] = slot_marks[slot].writing;
  end

  // symbol checks, run at SYMBOL_DONE
  int symbols_done;
  int pilots_done;
  int data_offset;
  int overflow_symbols;
  int checked_values;

  task automatic check_symbol(input frame_event_t ev);
    int k_count;
    int errors;
    bit compare;
    k_count = int'(ev.cfg.num_sc);
    compare = ev.overflow_count == 0;
    errors  = 0;
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int k = 0; k < k_count; k++) begin
        if (written_count[ev.slot][a][k] != 1) begin
          $fatal(1, "frame %0d symbol %0d antenna %0d k %0d written %0d times", ev.cfg.frame_id,
                 ev.symbol, a, k, written_count[ev.slot][a][k]);
        end
        if (compare && (written_re[ev.slot][a][k] != spectra_re[data_offset+a*k_count+k] ||
                        written_im[ev.slot][a][k] != spectra_im[data_offset+a*k_count+k])) begin
          errors++;
          if (errors < 5) begin
            $display("frame %0d symbol %0d antenna %0d k %0d: got (%0d, %0d) expected (%0d, %0d)",
                     ev.cfg.frame_id, ev.symbol, a, k, written_re[ev.slot][a][k],
                     written_im[ev.slot][a][k], spectra_re[data_offset+a*k_count+k],
                     spectra_im[data_offset+a*k_count+k]);
          end
        end
        written_count[ev.slot][a][k] = 0;
        checked_values++;
      end
    end
    if (errors != 0)
      $fatal(1, "%0d mismatches in frame %0d symbol %0d", errors, ev.cfg.frame_id, ev.symbol);
    if (!compare) overflow_symbols++;
    data_offset += NUM_ANT * k_count;
  endtask

  // ring read-back of the last symbol through the read port
  slot_t readback_slot;
  int readback_offset;
  int readback_k;
  int readback_count;
  bit readback_compare;
  int readback_pending[$];
  int readback_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      readback_k = -1;
      readback_pending.delete();
    end else begin
      rd_valid <= 1'b0;
      if (readback_k >= 0 && readback_k < readback_count) begin
        rd_valid <= 1'b1;
        rd_slot <= readback_slot;
        rd_sc <= SC_W'(readback_k);
        readback_pending.push_back(readback_k);
        readback_k++;
      end
    end
  end

  always @(posedge clk) begin
    int k;
    if (rst_n && readback_pending.size() > 0 && $past(rd_valid, SYMBOL_RD_LATENCY)) begin
      k = readback_pending.pop_front();
      for (int a = 0; a < NUM_ANT; a++) begin
        if (readback_compare && (rd_data[a].re != spectra_re[readback_offset+a*readback_count+k] ||
                                 rd_data[a].im != spectra_im[readback_offset+a*readback_count+k])) begin
          $fatal(1, "ring read slot %0d antenna %0d k %0d: got (%0d, %0d)", readback_slot, a, k,
                 rd_data[a].re, rd_data[a].im);
        end
      end
      readback_checked++;
    end
  end

  // pilot stream
  int pilot_k;
  int pilot_antenna_next;
  int pilot_offset;
  int pilot_last_cycle;

  always @(posedge clk) begin
    int index;
    if (!rst_n) begin
      pilot_k = 0;
      pilot_antenna_next = 0;
    end else if (pilot_valid) begin
      if (int'(pilot_antenna) != pilot_antenna_next)
        $fatal(1, "pilot antenna %0d out of order", pilot_antenna);
      if (int'(pilot_sc) != pilot_k) $fatal(1, "pilot k %0d, expected %0d", pilot_sc, pilot_k);
      if (pilot_last != (pilot_k == int'(pilot_cfg.num_sc) - 1))
        $fatal(1, "pilot last flag at k %0d", pilot_k);
      index = pilot_offset + pilot_antenna_next * int'(pilot_cfg.num_sc) + pilot_k;
      if (pilots_done < pilot_count && drops[pilot_cfg.frame_id][0] == 0 &&
          (pilot_data.re != spectra_re[index] || pilot_data.im != spectra_im[index])) begin
        $fatal(1, "pilot frame %0d antenna %0d k %0d: got (%0d, %0d) expected (%0d, %0d)",
               pilot_cfg.frame_id, pilot_antenna, pilot_k, pilot_data.re, pilot_data.im,
               spectra_re[index], spectra_im[index]);
      end
      pilot_k++;
      if (pilot_last) begin
        pilot_k = 0;
        pilot_antenna_next = (pilot_antenna_next + 1) % NUM_ANT;
        if (pilot_antenna_next == 0) begin
          pilot_offset += NUM_ANT * int'(pilot_cfg.num_sc);
          pilot_last_cycle = cycle;
        end
      end
    end else if (pilot_k != 0) begin
      $fatal(1, "pilot stream of antenna %0d broken at k %0d", pilot_antenna_next, pilot_k);
    end
  end

  // events
  always @(posedge clk) begin
    event_t expected;
    int total;
    if (rst_n && frame_event.valid) begin
      if (frame_event.kind inside {EVENT_FRAME_START, EVENT_FRAME_DROP, EVENT_FRAME_CUT,
                                   EVENT_FRAME_REFUSED}) begin
        if (events_in.size() == 0) $fatal(1, "unexpected event %s", frame_event.kind.name());
        expected = events_in.pop_front();
        if (int'(frame_event.kind) != expected.kind ||
            (expected.kind != 5 && int'(frame_event.cfg.frame_id) != expected.frame_id) ||
            (expected.kind == 4 && int'(frame_event.symbol) != expected.symbol)) begin
          $fatal(1, "event %s frame %0d symbol %0d, expected kind %0d frame %0d symbol %0d",
                 frame_event.kind.name(), frame_event.cfg.frame_id, frame_event.symbol,
                 expected.kind, expected.frame_id, expected.symbol);
        end
        if (frame_event.kind == EVENT_FRAME_DROP) start_index++;
        if (frame_event.kind == EVENT_FRAME_REFUSED) refused_starts++;
        $display("[%0d] %s frame %0d symbol %0d", cycle, frame_event.kind.name(),
                 frame_event.cfg.frame_id, frame_event.symbol);
      end else begin
        if (events_out.size() == 0) $fatal(1, "unexpected event %s", frame_event.kind.name());
        expected = events_out.pop_front();
        if (int'(frame_event.kind) != expected.kind || int'(frame_event.cfg.frame_id) != expected.frame_id ||
            int'(frame_event.symbol) != expected.symbol ||
            (expected.kind == 2 && int'(frame_event.slot) != expected.slot)) begin
          $fatal(
              1,
              "event %s frame %0d symbol %0d slot %0d, expected kind %0d frame %0d symbol %0d slot %0d",
              frame_event.kind.name(), frame_event.cfg.frame_id, frame_event.symbol,
              frame_event.slot, expected.kind, expected.frame_id, expected.symbol, expected.slot);
        end
        if (frame_event.kind inside {EVENT_PILOT_DONE, EVENT_SYMBOL_DONE}) begin
          total = drops[frame_event.cfg.frame_id][frame_event.symbol];
          if (int'(frame_event.overflow_count) != total || frame_event.overflow != (total != 0)) begin
            $fatal(1, "frame %0d symbol %0d reports %0d dropped samples, the antennas lost %0d",
                   frame_event.cfg.frame_id, frame_event.symbol, frame_event.overflow_count, total);
          end
        end
        if (frame_event.kind == EVENT_SYMBOL_DONE) begin
          if (slot_marks[frame_event.slot].writing ||
              int'(slot_marks[frame_event.slot].number) !=
              (slot_number[frame_event.slot] & 16'hFFFF)) begin
            $fatal(1, "SYMBOL_DONE of slot %0d finds mark %p, want symbol %0d written",
                   frame_event.slot, slot_marks[frame_event.slot], slot_number[frame_event.slot]);
          end
          // symbol rate of the shared transform, between data symbols of one frame
          if (frame_event.symbol > 1 && int'(frame_event.cfg.frame_id) == last_done_frame) begin
            interval = cycle - last_done_cycle;
            size = int'(frame_event.cfg.fft_size);
            if (interval < (2048 << size))
              $fatal(1, "symbols %0d cycles apart, faster than 4N", interval);
            if (interval < interval_min[size]) interval_min[size] = interval;
          end
          last_done_frame = int'(frame_event.cfg.frame_id);
          last_done_cycle = cycle;
          readback_slot = frame_event.slot;
          readback_offset = data_offset;
          readback_count = int'(frame_event.cfg.num_sc);
          readback_compare = frame_event.overflow_count == 0;
          readback_k = 0;
          check_symbol(frame_event);
          symbols_done++;
        end
        if (frame_event.kind == EVENT_PILOT_DONE) pilots_done++;
        $display("[%0d] %s frame %0d symbol %0d slot %0d overflow %0d", cycle,
                 frame_event.kind.name(), frame_event.cfg.frame_id, frame_event.symbol,
                 frame_event.slot, frame_event.overflow_count);
      end
    end
    if (rst_n && armed_take) start_index++;
  end

  // transform throughput
  int last_done_frame = -1;
  int last_done_cycle;
  int interval;
  int size;
  int interval_min[3] = '{1 << 30, 1 << 30, 1 << 30};

  // nothing is accepted in reset
  always @(posedge clk) begin
    if (!port_rst_n && tready != '0) $fatal(1, "o_ant_tready high in reset");
  end

  // A frame start is a TUSER sample 16 or more cycles after the previous one,
  // or the first after reset. Its take comes in the next cycle, if armed.
  int last_start;
  bit take_expected;
  int takes_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_start = -1;
      take_expected <= 1'b0;
    end else begin
      if (armed_take !== take_expected) begin
        $fatal(1, "o_armed_take %b at cycle %0d, expected %b", armed_take, cycle, take_expected);
      end
      if (take_expected) takes_checked++;
      take_expected <= 1'b0;
      if ((tvalid & tuser) != '0 && (last_start < 0 || cycle - last_start >= 16)) begin
        last_start = cycle;
        take_expected <= armed_valid;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  task automatic start_streams(input int index);
    u_ant0.start($sformatf("%s/ant0_p%0d.txt", outdir, index));
    u_ant1.start($sformatf("%s/ant1_p%0d.txt", outdir, index));
    u_ant2.start($sformatf("%s/ant2_p%0d.txt", outdir, index));
    u_ant3.start($sformatf("%s/ant3_p%0d.txt", outdir, index));
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "+outdir not given");
    load_phase(0);
    data_offset  = 0;
    pilot_offset = pilot_base;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    start_streams(0);

    // phase 0 ends with a reset in the middle of its last frame
    wait (sample_index[0] >= reset_sample);
    @(posedge clk);
    rst_n <= 1'b0;
    $display("[%0d] reset in mid-frame", cycle);
    foreach (events_in[i]) $fatal(1, "input event %0d of phase 0 never came", events_in[i].kind);
    for (int i = chan_index; i < chan_ids.size(); i++) begin
      if (!chan_optional[i]) $fatal(1, "channel of frame %0d never came", chan_ids[i]);
    end
    foreach (events_out[i]) begin
      if (!events_out[i].optional)
        $fatal(
            1,
            "output event kind %0d frame %0d never came",
            events_out[i].kind,
            events_out[i].frame_id
        );
    end
    $display("phase 0: %0d data symbols and %0d pilots checked, %0d with dropped samples",
             symbols_done, pilots_done, overflow_symbols);
    for (int s = 0; s < 3; s++) begin
      $display("N = %0d: closest data symbols %0d cycles apart (4N = %0d)", 512 << s,
               interval_min[s], 2048 << s);
    end
    // the overloaded 2048-point frame keeps the transform busy, so symbols leave every 4N cycles
    if (interval_min[2] != 8192) $fatal(1, "2048-point symbols are not sustained at 4N cycles");
    wait (!(|busy));
    repeat (20) @(posedge clk);
    // writes of the frame cut by the reset are not checked
    for (int entry = 0; entry < RING_ENTRIES; entry++) begin
      for (int a = 0; a < NUM_ANT; a++) chan_shadow_count[entry][a] = 0;
    end

    // phase 1: the first sample arrives in the first cycle after the unit's reset
    load_phase(1);
    data_offset  = 0;
    pilot_offset = pilot_base;
    symbols_done = 0;
    pilots_done  = 0;
    u_ant0.set_timing(4, 0);
    u_ant1.set_timing(4, 0);
    u_ant2.set_timing(4, 0);
    u_ant3.set_timing(4, 0);
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    if (unit_rst_n) $fatal(1, "the unit left reset with rst_n");
    start_streams(1);
    @(negedge clk);
    if (!unit_rst_n || !(&(tvalid & tuser)))
      $fatal(1, "the frame start is not in the first cycle after reset");
    first_after_reset = 1;
    wait (events_out.size() == 0 && events_in.size() == 0 && chan_index == chan_ids.size());
    repeat (100) @(posedge clk);
    if (!first_after_reset) $fatal(1, "no sample in the first cycle after reset");
    $display("phase 1: %0d data symbols and %0d pilots checked", symbols_done, pilots_done);
    $display("%0d values checked, %0d ring read-backs, %0d channel values checked", checked_values,
             readback_checked, chan_checked);
    $display("ingress: %0d ring writes of %0d data symbols found their slot marked", mark_writes,
             mark_symbols);
    if (mark_writes == 0) $fatal(1, "no ring write seen");
    if (refused_starts == 0) $fatal(1, "no frame start refused");
    $display("ingress: %0d frame starts refused", refused_starts);
    $display("ingress: %0d configuration takes checked", takes_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
