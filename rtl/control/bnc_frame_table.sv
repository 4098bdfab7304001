module bnc_frame_table
  import bnc_pkg::*;
  import bnc_control_pkg::*;
#(
    parameter  int RECORDS  = 16,
    localparam int RECORD_W = $clog2(RECORDS)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  cycle_t                                       i_cycle,
    input  cycle_t                                       i_latency,
    input  frame_event_t                                 i_event,
    input  chan_frame_t                                  i_chan_frame,
    input  logic                                         i_sweep_done_valid,
    input  sweep_done_t                                  i_sweep_done,
    input  logic                                         i_admit,
    input  frame_id_t                                    i_admit_frame,
    input  logic         [NUM_CW_JOB_W-1:0]              i_admit_cw,
    output logic                                         o_admit_room,
    output logic         [    RECORD_W-1:0]              o_admit_record,
    input  logic         [     RECORDS-1:0]              i_busy,
    input  logic         [     RECORDS-1:0]              i_reading,
    input  logic         [     RECORDS-1:0]              i_detecting,
    output logic                                         o_start,
    output logic         [    RECORD_W-1:0]              o_start_record,
    output logic         [     RECORDS-1:0]              o_orphan,
    output logic         [     RECORDS-1:0]              o_end,
    output logic                                         o_deadline_valid,
    output logic         [    RECORD_W-1:0]              o_deadline_record,
    output cycle_t                                       o_deadline,
    output logic         [     RECORDS-1:0]              o_input_error,
    output logic         [     RECORDS-1:0][       15:0] o_overflow,
    output logic                                         o_retire,
    output logic         [    RECORD_W-1:0]              o_retire_record,
    output logic         [          CW_W:0]              o_retire_cw,
    output logic                                         o_weight_release,
    output logic         [     RECORDS-1:0][SLOTS_W-1:0] o_slots_left,
    output logic         [     RECORDS-1:0]              o_release_due,
    output logic         [     RECORDS-1:0]              o_release_due_next,
    output logic         [     RECORDS-1:0]              o_swept,
    output logic         [     RECORDS-1:0]              o_slot_reused,
    output logic         [     SLOTS_W-1:0]              o_catchup,
    output logic                                         o_catchup_settling,
    output logic                                         o_full,
    output logic                                         o_start_room
);

  localparam int COUNT_W = $clog2(RECORDS + 1);
  localparam int SPAN_W = 18;
  localparam int WORK_W = SC_W + SYMBOL_W;
  localparam int BACKLOG_W = WORK_W + $clog2(RECORDS);
  localparam int CATCHUP_FREE = 1600;
  localparam int CATCHUP_STEP_W = 9;
  localparam int HALF = RECORDS / 2;

  typedef logic [RECORD_W-1:0] record_t;

  typedef struct packed {
    logic                started;
    logic                orphan;
    frame_id_t           frame_id;
    logic                chan_done;
    logic                lost;
    logic                input_error;
    logic [SYMBOL_W-1:0] expected;
    logic [SYMBOL_W-1:0] swept;
    logic [SYMBOL_W-1:0] received;
    logic [CW_W:0]       cw_total;
    logic [15:0]         overflow;
    sc_t                 num_sc;
    logic                has_slot;
    slot_t               first_slot;
    logic                slot_due;
    logic                weight_due;
  } frame_record_t;

  logic [RECORDS-1:0] valid_r;
  frame_record_t [RECORDS-1:0] records_r;
  record_t head_r;
  record_t tail_r;
  logic [COUNT_W-1:0] count_r;
  logic [RECORDS-1:0] event_hit;
  logic [16:0] overflow_sum;
  record_t newest;
  logic joinable;
  logic admit_new;
  logic start_event;
  logic symbol_event;
  logic cut_event;
  logic start_match;
  record_t start_index;
  logic start_new;
  logic start_accept;
  logic [RECORDS-1:0] orphan_hit;
  logic retire;
  logic [RECORDS-1:0] chan_hit;
  logic [RECORDS-1:0] sweep_hit;

  // ring slots and weight-ring room
  logic data_event;
  slot_t ring_next_r;
  logic [RECORDS-1:0][SLOT_W-1:0] slot_distance_r;
  logic [RECORDS-1:0] weight_holder;
  logic chan_store;
  logic chan_record_started;
  sc_t chan_sc;
  logic [RING_W+1:0] weight_total_r;
  logic weight_short_r;
  logic [RECORDS-1:0] weights_given_r;
  record_t weight_head_r;
  logic give_up;
  logic weight_release_r;
  logic start_room_r;
  logic start_room_last_r;

  // sweep backlog and catch-up charge
  logic [RECORDS-1:0][WORK_W-1:0] work_r;
  logic [1:0][BACKLOG_W-1:0] half_r;
  logic [BACKLOG_W-1:0] backlog;
  logic [SLOTS_W-1:0] catchup_r;
  logic [3:0] symbol_d_r;

  // deadline pipeline
  logic span_valid_r;
  record_t span_record_r;
  cycle_t span_start_r;
  logic [SPAN_W-1:0] span_r;
  logic [11:0] symbol_samples;

  assign newest = tail_r - 1'b1;
  assign joinable = count_r != '0 && valid_r[newest] && !records_r[newest].started &&
      !records_r[newest].orphan && records_r[newest].frame_id == i_admit_frame;
  // The take of a frame refused in cycle T reaches the host in T + 1, where
  // a job of that frame can still be offered while two releases have left 14
  // records in use. No new record is therefore created in the cycle after
  // o_start_room was low.
  assign o_admit_room = joinable || (count_r < COUNT_W'(RECORDS - 1) && start_room_last_r);
  assign o_admit_record = joinable ? newest : tail_r;
  assign admit_new = i_admit && !joinable;

  // frame start binds the unstarted record of the same frame
  assign start_event = i_event.valid && i_event.kind == EVENT_FRAME_START;
  assign symbol_event = i_event.valid &&
      (i_event.kind == EVENT_PILOT_DONE || i_event.kind == EVENT_SYMBOL_DONE);
  assign cut_event = i_event.valid && i_event.kind == EVENT_FRAME_CUT;

  always_comb begin
    start_match = 1'b0;
    start_index = tail_r;
    orphan_hit  = '0;
    for (int index = 0; index < RECORDS; index++) begin
      if (start_event && valid_r[index] && !records_r[index].started &&
          !records_r[index].orphan) begin
        if (records_r[index].frame_id == i_event.cfg.frame_id) begin
          start_match = 1'b1;
          start_index = record_t'(index);
        end else begin
          orphan_hit[index] = 1'b1;
        end
      end
    end
  end

  // The ingress refuses a frame start while every record is in use, so a
  // start that would need a record then is a fault of the neighbour. It is
  // ignored, to avoid overwriting the oldest record, and asserted below.
  assign start_accept = start_event && (start_match || !o_full);
  assign start_new = start_accept && !start_match;
  assign o_orphan = start_accept ? orphan_hit : '0;

  // reports matched by frame identifier among started records
  always_comb begin
    overflow_sum = '0;
    for (int index = 0; index < RECORDS; index++) begin
      event_hit[index] = valid_r[index] && records_r[index].started &&
          !records_r[index].orphan && records_r[index].frame_id == i_event.cfg.frame_id;
      if (event_hit[index]) begin
        overflow_sum = 17'(records_r[index].overflow) + 17'(i_event.overflow_count);
      end
      chan_hit[index] = i_chan_frame.valid && valid_r[index] && records_r[index].started &&
          !records_r[index].chan_done && records_r[index].frame_id == i_chan_frame.cfg.frame_id;
      sweep_hit[index] = i_sweep_done_valid && valid_r[index] && records_r[index].started &&
          records_r[index].swept < records_r[index].expected &&
          records_r[index].frame_id == i_sweep_done.frame_id;
    end
  end

  always_comb begin
    o_end = '0;
    for (int index = 0; index < RECORDS; index++) begin
      if (chan_hit[index] && i_chan_frame.lost) begin
        o_end[index] = 1'b1;
      end
    end
    if (cut_event) begin
      o_end = o_end | event_hit;
    end
  end

  always_comb begin
    chan_store = 1'b0;
    chan_record_started = 1'b0;
    chan_sc = '0;
    for (int index = 0; index < RECORDS; index++) begin
      if (chan_hit[index] && !i_chan_frame.lost) begin
        chan_store = 1'b1;
        chan_record_started = records_r[index].started;
        chan_sc = records_r[index].num_sc;
      end
    end
  end

  // Slot f of a record is written again after the writes of the slots from
  // ring_next_r up to f - 1, so the distance counts the slots still ahead of it.
  assign data_event = i_event.valid && i_event.kind == EVENT_SYMBOL_DONE;

  always_comb begin
    for (int index = 0; index < RECORDS; index++) begin
      weight_holder[index] = valid_r[index] && records_r[index].started &&
          records_r[index].chan_done && !records_r[index].lost && !weights_given_r[index];
      o_release_due[index] = records_r[index].slot_due || records_r[index].weight_due ||
          weights_given_r[index];
      o_slot_reused[index] = valid_r[index] && records_r[index].has_slot &&
          slot_distance_r[index] == '0;
      o_swept[index] = records_r[index].started &&
          (records_r[index].lost || records_r[index].swept >= records_r[index].expected);
      o_slots_left[index] = (!records_r[index].has_slot) ? '1 :
          (o_release_due[index] ? '0 : SLOTS_W'(slot_distance_r[index]));
    end
  end

  // Release flags of the next cycle for the records that stay in use, for
  // registers that copy them. Such a record can only gain a flag, and the
  // admission and the frame start, which create records, stay off this path.
  always_comb begin
    for (int index = 0; index < RECORDS; index++) begin
      o_release_due_next[index] = o_release_due[index] ||
          (valid_r[index] && records_r[index].has_slot && slot_distance_r[index] <= SLOT_W'(1)) ||
          (weight_head_r == record_t'(index) && ((weight_short_r && weight_holder[index]) || give_up));
    end
  end

  // The distances are registered from the event itself, so they change in the
  // same cycle as ring_next_r and keep the subtraction off the grant path. A
  // record that takes its first slot with this symbol is symbol slots away.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_distance_r <= '0;
    end else if (data_event) begin
      for (int index = 0; index < RECORDS; index++) begin
        if (event_hit[index] && !records_r[index].has_slot) begin
          slot_distance_r[index] <= SLOT_W'(0) - SLOT_W'(i_event.symbol);
        end else begin
          slot_distance_r[index] <= records_r[index].first_slot - i_event.slot - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_next_r <= '0;
      weight_total_r <= '0;
      weight_short_r <= 1'b0;
    end else begin
      if (data_event) begin
        ring_next_r <= i_event.slot + 1'b1;
      end
      // weight-ring entries of the frames whose estimate was stored
      weight_total_r <= weight_total_r +
          ((chan_store && chan_record_started) ? (RING_W + 2)'(chan_sc) : '0) -
          ((give_up && weight_holder[weight_head_r]) ?
          (RING_W + 2)'(records_r[weight_head_r].num_sc) : '0);
      weight_short_r <= weight_total_r > (RING_W + 2)'(RING_ENTRIES);
    end
  end

  // Weights are given up in record order once the frame is swept and no pass
  // of it can still read them: none in detection, and none can be granted
  // because its codewords are final or its release is due. Completions that
  // wait, and decodes held up by write responses, then hold no weight room.
  // The record itself leaves later, once its jobs' completions are formed.
  assign give_up = valid_r[weight_head_r] && !weights_given_r[weight_head_r] &&
      !i_detecting[weight_head_r] &&
      (!i_reading[weight_head_r] || o_release_due[weight_head_r]) &&
      (records_r[weight_head_r].orphan ||
      (records_r[weight_head_r].started && records_r[weight_head_r].chan_done &&
      (records_r[weight_head_r].lost ||
      records_r[weight_head_r].swept >= records_r[weight_head_r].expected)));

  // The release is registered because it drives the weight ring's pop and
  // adder, so the ring frees the region one cycle after it was given up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_release_r <= 1'b0;
    end else begin
      weight_release_r <= give_up && weight_holder[weight_head_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weights_given_r <= '0;
      weight_head_r   <= '0;
    end else begin
      if (admit_new) begin
        weights_given_r[tail_r] <= 1'b0;
      end
      if (start_new) begin
        weights_given_r[start_index] <= 1'b0;
      end
      if (give_up) begin
        weights_given_r[weight_head_r] <= 1'b1;
        weight_head_r <= weight_head_r + 1'b1;
      end
    end
  end

  assign retire = valid_r[head_r] && weights_given_r[head_r] && !i_busy[head_r];

  // registered for the ingress, which decides on it in the cycle of a frame start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_room_r <= 1'b1;
      start_room_last_r <= 1'b1;
    end else begin
      start_room_r <= count_r != COUNT_W'(RECORDS);
      start_room_last_r <= start_room_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      records_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
    end else begin
      // admission
      if (admit_new) begin
        valid_r[tail_r] <= 1'b1;
        records_r[tail_r] <= '0;
        records_r[tail_r].frame_id <= i_admit_frame;
        records_r[tail_r].cw_total <= (CW_W + 1)'(i_admit_cw);
      end else if (i_admit) begin
        records_r[newest].cw_total <= records_r[newest].cw_total + (CW_W + 1)'(i_admit_cw);
      end

      // start
      for (int index = 0; index < RECORDS; index++) begin
        if (o_orphan[index]) begin
          records_r[index].orphan <= 1'b1;
          records_r[index].input_error <= 1'b1;
        end
      end
      if (start_accept) begin
        valid_r[start_index] <= 1'b1;
        if (start_new) begin
          records_r[start_index] <= '0;
          records_r[start_index].frame_id <= i_event.cfg.frame_id;
        end
        records_r[start_index].started  <= 1'b1;
        records_r[start_index].expected <= i_event.cfg.num_symbols;
        records_r[start_index].num_sc   <= i_event.cfg.num_sc;
      end

      // Symbol and cut events of a frame can arrive after the next frame
      // started, so they find their record by frame identifier.
      for (int index = 0; index < RECORDS; index++) begin
        if (event_hit[index] && symbol_event && i_event.overflow_count != '0) begin
          records_r[index].overflow <= overflow_sum[16] ? '1 : overflow_sum[15:0];
          records_r[index].input_error <= 1'b1;
        end
        if (event_hit[index] && data_event && records_r[index].received != '1) begin
          records_r[index].received <= records_r[index].received + 1'b1;
        end
        if (event_hit[index] && data_event && !records_r[index].has_slot) begin
          records_r[index].has_slot   <= 1'b1;
          records_r[index].first_slot <= i_event.slot - slot_t'(i_event.symbol) + 1'b1;
        end
        if (valid_r[index] && records_r[index].has_slot && slot_distance_r[index] <= SLOT_W'(1)) begin
          records_r[index].slot_due <= 1'b1;
        end
        // The cut count includes the pilot. Without the pilot no channel
        // report will come, so the frame is finished as if its estimate was lost.
        if (event_hit[index] && cut_event) begin
          records_r[index].input_error <= 1'b1;
          if (i_event.symbol == '0) begin
            records_r[index].expected <= '0;
            records_r[index].chan_done <= 1'b1;
            records_r[index].lost <= 1'b1;
          end else begin
            records_r[index].expected <= i_event.symbol - 1'b1;
          end
        end
      end

      // channel estimate stored or lost, and sweep progress
      for (int index = 0; index < RECORDS; index++) begin
        if (chan_hit[index]) begin
          records_r[index].chan_done <= 1'b1;
          if (i_chan_frame.lost) begin
            records_r[index].lost <= 1'b1;
            records_r[index].input_error <= 1'b1;
          end
        end
        if (sweep_hit[index]) begin
          records_r[index].swept <= records_r[index].swept + 1'b1;
        end
      end

      // the oldest frame gives up its weights to a later frame short of room
      if (weight_short_r && weight_holder[weight_head_r]) begin
        records_r[weight_head_r].weight_due <= 1'b1;
      end

      // retire
      if (retire) begin
        valid_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
      if (admit_new || start_new) begin
        tail_r <= tail_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(admit_new || start_new) - COUNT_W'(retire);
    end
  end

  // Sweep work waiting, in subcarrier symbols: K for every received data
  // symbol not yet swept, then two halves and the charge in slots.
  function automatic logic [WORK_W-1:0] symbol_work(
      logic [SYMBOL_W-1:0] received, logic [SYMBOL_W-1:0] expected, logic [SYMBOL_W-1:0] swept,
      sc_t num_sc);
    logic [SYMBOL_W-1:0] arrived;
    logic [SYMBOL_W-1:0] waiting;
    logic [WORK_W-1:0] work;
    arrived = received > expected ? expected : received;
    waiting = arrived > swept ? arrived - swept : '0;
    work = '0;
    for (int bit_index = 0; bit_index < SYMBOL_W; bit_index++) begin
      if (waiting[bit_index]) begin
        work = work + (WORK_W'(num_sc) << bit_index);
      end
    end
    return work;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_r <= '0;
      half_r <= '0;
      catchup_r <= '0;
      symbol_d_r <= '0;
    end else begin
      for (int index = 0; index < RECORDS; index++) begin
        work_r[index] <= (valid_r[index] && records_r[index].started && !records_r[index].lost) ?
            symbol_work(records_r[index].received, records_r[index].expected,
            records_r[index].swept, records_r[index].num_sc) : '0;
      end
      for (int half = 0; half < 2; half++) begin
        logic [BACKLOG_W-1:0] sum;
        sum = '0;
        for (int index = 0; index < HALF; index++) begin
          sum = sum + BACKLOG_W'(work_r[half*HALF+index]);
        end
        half_r[half] <= sum;
      end
      if (backlog > BACKLOG_W'(CATCHUP_FREE)) begin
        logic [BACKLOG_W-1:0] slots;
        slots = (backlog - BACKLOG_W'(CATCHUP_FREE) + BACKLOG_W'(2 ** CATCHUP_STEP_W - 1)) >>
            CATCHUP_STEP_W;
        catchup_r <= slots > BACKLOG_W'(2 ** SLOTS_W - 1) ? '1 : SLOTS_W'(slots);
      end else begin
        catchup_r <= '0;
      end
      symbol_d_r <= {symbol_d_r[2:0], data_event};
    end
  end

  assign backlog = half_r[0] + half_r[1];
  assign o_catchup = catchup_r;

  // The charge takes in a data symbol in the fourth cycle after its event, and
  // the grant's slot tests are registered from it one cycle later.
  assign o_catchup_settling = symbol_d_r != '0;

  // deadline, end of the last data symbol plus the latency budget
  always_comb begin
    case (i_event.cfg.fft_size)
      FFT_512:  symbol_samples = 12'd512 + 12'(i_event.cfg.cp_len);
      FFT_1024: symbol_samples = 12'd1024 + 12'(i_event.cfg.cp_len);
      default:  symbol_samples = 12'd2048 + 12'(i_event.cfg.cp_len);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_valid_r <= 1'b0;
    end else begin
      span_valid_r <= start_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_accept) begin
      span_record_r <= start_index;
      span_start_r <= i_cycle;
      span_r <= {SPAN_W'(symbol_samples) * SPAN_W'(i_event.cfg.num_symbols + 1'b1)} << 2;
    end
  end

  assign o_deadline_valid = span_valid_r;
  assign o_deadline_record = span_record_r;
  assign o_deadline = span_start_r + cycle_t'(span_r) + i_latency;

  always_comb begin
    for (int index = 0; index < RECORDS; index++) begin
      o_input_error[index] = records_r[index].input_error;
      o_overflow[index] = records_r[index].overflow;
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{i_event.overflow, i_chan_frame.base,
                           i_chan_frame.noise_var, i_chan_frame.cfg, i_sweep_done.symbol,
                           i_sweep_done.slot};
  assign o_start = start_accept;
  assign o_start_record = start_index;
  assign o_retire = retire;
  assign o_retire_record = head_r;
  assign o_retire_cw = records_r[head_r].cw_total;
  assign o_weight_release = weight_release_r;
  assign o_full = count_r == COUNT_W'(RECORDS);
  assign o_start_room = start_room_r;

  // assertions
  if (RECORDS != 2 ** RECORD_W) begin : g_records_check
    $error("bnc_frame_table needs a power-of-two RECORDS");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_admit && start_event));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit |-> o_admit_room);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_event && !start_match |-> !o_full);

  // with every record in use, none is waiting for its frame start, so no job
  // of a frame that the ingress refuses can have been admitted
  for (genvar index = 0; index < RECORDS; index++) begin : g_full_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_full |-> !valid_r[index] || records_r[index].started || records_r[index].orphan);
  end

  // weights are given up in record order, before the record leaves
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r != '0 |-> valid_r[head_r]);

  logic [RECORD_W:0] given_count;
  logic [RECORD_W:0] given_span;

  assign given_count = $countones(valid_r & weights_given_r);
  assign given_span  = (RECORD_W + 1)'(record_t'(weight_head_r - head_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      given_count == given_span ||
      ((valid_r & weights_given_r) == '1 && weight_head_r == head_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(chan_hit));

  for (genvar index = 0; index < RECORDS; index++) begin : g_release_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[index] |=> !valid_r[index] || o_release_due[index] == $past(o_release_due_next[index]));
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sweep_hit));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chan_frame.valid |-> chan_hit != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(event_hit));

  // the charge never falls below the backlog of the records as they stand, once settled
  logic [BACKLOG_W-1:0] backlog_now;
  logic [SLOTS_W-1:0] catchup_now;

  always_comb begin
    logic [BACKLOG_W-1:0] slots;
    backlog_now = '0;
    for (int index = 0; index < RECORDS; index++) begin
      if (valid_r[index] && records_r[index].started && !records_r[index].lost) begin
        backlog_now = backlog_now + BACKLOG_W'(symbol_work(
            records_r[index].received, records_r[index].expected,
            records_r[index].swept, records_r[index].num_sc));
      end
    end
    slots = backlog_now > BACKLOG_W'(CATCHUP_FREE) ? (backlog_now - BACKLOG_W'(CATCHUP_FREE) +
        BACKLOG_W'(2 ** CATCHUP_STEP_W - 1)) >> CATCHUP_STEP_W : '0;
    catchup_now = slots > BACKLOG_W'(2 ** SLOTS_W - 1) ? '1 : SLOTS_W'(slots);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_catchup_settling |-> catchup_r >= catchup_now);

  // A frame whose estimate was lost is finished at its channel report, so its
  // record can leave before its cut and its queued symbols have passed the FFT.
  // Only such a frame may send an event that finds no record.
  logic [FRAME_IDS-1:0] lost_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_left_r <= '0;
    end else begin
      if (retire && records_r[head_r].started && records_r[head_r].lost) begin
        lost_left_r[records_r[head_r].frame_id] <= 1'b1;
      end
      if (start_accept) begin
        lost_left_r[i_event.cfg.frame_id] <= 1'b0;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (symbol_event || cut_event) |-> event_hit != '0 || lost_left_r[i_event.cfg.frame_id]);

  // every slotted record's distance against the slot registers as they stand
  for (genvar index = 0; index < RECORDS; index++) begin : g_distance_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[index] && records_r[index].has_slot |->
        slot_distance_r[index] == SLOT_W'(records_r[index].first_slot - ring_next_r));
  end

endmodule
