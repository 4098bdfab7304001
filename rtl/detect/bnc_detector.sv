module bnc_detector
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input frame_event_t i_event,
    input slot_mark_t [NUM_SLOTS-1:0] i_slot_marks,
    input weight_progress_t i_weight_progress,
    input job_alloc_t [NUM_JOBS-1:0] i_jobs,
    input cw_soft_t [NUM_CW-1:0] i_cw_soft,
    input logic i_pass_valid,
    output logic o_pass_ready,
    input pass_cmd_t i_pass,
    output logic o_sym_rd_valid,
    output slot_t o_sym_rd_slot,
    output sc_t o_sym_rd_sc,
    input iq_t [NUM_ANT-1:0] i_sym_rd_data,
    output logic o_weight_rd_valid,
    output ring_addr_t o_weight_rd_entry,
    input weight_entry_t i_weight_rd_data,
    output logic o_soft_rd_valid,
    output slot_t o_soft_rd_slot,
    output sc_t o_soft_rd_sc,
    output logic [NUM_LAYERS-1:0] o_soft_rd_version,
    input soft_value_t [NUM_LAYERS-1:0] i_soft_rd_data,
    output logic o_det_valid,
    input logic i_det_ready,
    output det_beat_t o_det_data,
    output logic o_sweep_done_valid,
    output sweep_done_t o_sweep_done,
    output logic o_pass_done_valid,
    output pass_cmd_t o_pass_done,
    output logic [LLR_LANES-1:0] o_cw_start_valid,
    output cw_start_wr_t [LLR_LANES-1:0] o_cw_start
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );


  localparam int OUT_DEPTH = 32;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int BEATS_PER_SC = 2;
  localparam int RESERVE_W = OUT_COUNT_W + 1;

  // symbol queue and weight progress
  logic head_valid;
  slot_t head_slot;
  logic [SYMBOL_W-1:0] head_symbol;
  frame_id_t head_frame;
  sc_t head_num_sc;
  logic [2:0] head_layers;
  logic head_pop;
  logic weight_known;
  logic weight_complete;
  ring_addr_t weight_base;
  sc_t weight_written;
  frame_id_t pass_frame;
  logic pass_frame_known;
  ring_addr_t pass_frame_base;
  logic [NUM_SLOTS-1:0][2:0] slot_layers;
  slot_mark_t [NUM_SLOTS-1:0] slot_marks_r;
  slot_record_t [NUM_SLOTS-1:0] slot_records;

  // The ingress marks cross the chip, so they are registered here. The copy follows its input
  // in reset too, so an event in the first cycle after reset finds the marks it was sent with.
  always_ff @(posedge i_clk) begin
    slot_marks_r <= i_slot_marks;
  end

  bnc_detect_frames u_frames (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_event          (i_event),
      .i_weight_progress(i_weight_progress),
      .o_head_valid     (head_valid),
      .o_head_slot      (head_slot),
      .o_head_symbol    (head_symbol),
      .o_head_frame     (head_frame),
      .o_head_num_sc    (head_num_sc),
      .o_head_layers    (head_layers),
      .i_head_pop       (head_pop),
      .o_weight_known   (weight_known),
      .o_weight_complete(weight_complete),
      .o_weight_base    (weight_base),
      .o_weight_written (weight_written),
      .i_pass_frame     (pass_frame),
      .o_pass_known     (pass_frame_known),
      .o_pass_base      (pass_frame_base),
      .o_slot_layers    (slot_layers),
      .i_slot_marks     (slot_marks_r),
      .o_slot_records   (slot_records)
  );

  // sweep
  logic sweep_rd_valid;
  slot_t sweep_rd_slot;
  sc_t sweep_rd_sc;
  ring_addr_t sweep_rd_entry;
  logic sweep_busy;
  logic pass_hold;
  logic sweep_done_valid;
  logic room;
  logic issue;
  logic sweep_half_valid;
  logic sweep_half;
  logic [2:0] sweep_half_layers;
  det_route_t [LLR_LANES-1:0] sweep_half_routes;
  logic owner_wr_valid;
  slot_t owner_wr_slot;
  sc_t owner_wr_sc;
  owner_word_t owner_wr_data;
  logic [LLR_LANES-1:0] start_wr_valid;
  cw_t [LLR_LANES-1:0] start_wr_cw;
  cw_start_t [LLR_LANES-1:0] start_wr_data;

  bnc_detect_sequencer u_sequencer (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_jobs            (i_jobs),
      .i_head_valid      (head_valid),
      .i_head_slot       (head_slot),
      .i_head_symbol     (head_symbol),
      .i_head_frame      (head_frame),
      .i_head_num_sc     (head_num_sc),
      .i_head_layers     (head_layers),
      .o_head_pop        (head_pop),
      .i_weight_known    (weight_known),
      .i_weight_complete (weight_complete),
      .i_weight_base     (weight_base),
      .i_weight_written  (weight_written),
      .i_slot_marks      (slot_marks_r),
      .i_next_slot_marks (i_slot_marks),
      .i_slot_records    (slot_records),
      .i_room            (room),
      .i_hold            (pass_hold),
      .o_busy            (sweep_busy),
      .o_issue           (issue),
      .o_rd_valid_next   (sweep_rd_valid),
      .o_rd_slot_next    (sweep_rd_slot),
      .o_rd_sc_next      (sweep_rd_sc),
      .o_rd_entry_next   (sweep_rd_entry),
      .o_half_valid      (sweep_half_valid),
      .o_half            (sweep_half),
      .o_half_layers     (sweep_half_layers),
      .o_half_routes     (sweep_half_routes),
      .o_owner_wr_valid  (owner_wr_valid),
      .o_owner_wr_slot   (owner_wr_slot),
      .o_owner_wr_sc     (owner_wr_sc),
      .o_owner_wr_data   (owner_wr_data),
      .o_start_wr_valid  (start_wr_valid),
      .o_start_wr_cw     (start_wr_cw),
      .o_start_wr_data   (start_wr_data),
      .o_cw_start_valid  (o_cw_start_valid),
      .o_cw_start        (o_cw_start),
      .o_sweep_done_valid_next(sweep_done_valid),
      .o_sweep_done      (o_sweep_done)
  );

  // per-codeword passes
  logic start_rd_valid;
  cw_t start_rd_cw;
  cw_start_t start_rd_data;
  logic pass_step;
  logic owner_rd_valid;
  slot_t owner_rd_slot;
  sc_t owner_rd_sc;
  owner_word_t owner_rd_data;
  logic soft_rd_valid;
  soft_value_t [NUM_LAYERS-1:0] prior;
  logic pass_rd_claim;
  logic pass_rd_valid;
  slot_t pass_rd_slot;
  sc_t pass_rd_sc;
  ring_addr_t pass_rd_entry;
  logic pass_half_valid;
  logic pass_half;
  logic [2:0] pass_half_layers;
  det_route_t [LLR_LANES-1:0] pass_half_routes;
  logic pass_done_valid;
  logic pass_ready;

  bnc_detect_pass u_pass (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_jobs           (i_jobs),
      .i_cw_soft        (i_cw_soft),
      .i_pass_valid     (i_pass_valid),
      .o_pass_ready_next(pass_ready),
      .i_pass           (i_pass),
      .o_start_rd_valid (start_rd_valid),
      .o_start_rd_cw    (start_rd_cw),
      .i_start_rd_data  (start_rd_data),
      .o_frame          (pass_frame),
      .i_frame_known    (pass_frame_known),
      .i_frame_base     (pass_frame_base),
      .i_slot_layers    (slot_layers),
      .i_slot_marks     (slot_marks_r),
      .i_next_slot_marks(i_slot_marks),
      .i_slot_records   (slot_records),
      .i_sweep_busy     (sweep_busy),
      .i_room           (room),
      .i_owner_wr_valid (owner_wr_valid),
      .i_owner_wr_slot  (owner_wr_slot),
      .o_step           (pass_step),
      .o_hold           (pass_hold),
      .o_owner_rd_valid (owner_rd_valid),
      .o_owner_rd_slot  (owner_rd_slot),
      .o_owner_rd_sc    (owner_rd_sc),
      .i_owner_rd_data  (owner_rd_data),
      .o_soft_rd_valid_next(soft_rd_valid),
      .o_soft_rd_slot   (o_soft_rd_slot),
      .o_soft_rd_sc     (o_soft_rd_sc),
      .o_soft_rd_version(o_soft_rd_version),
      .i_soft_rd_data   (i_soft_rd_data),
      .o_prior          (prior),
      .o_ring_rd_claim_next(pass_rd_claim),
      .o_ring_rd_valid_next(pass_rd_valid),
      .o_ring_rd_slot_next (pass_rd_slot),
      .o_ring_rd_sc_next   (pass_rd_sc),
      .o_ring_rd_entry_next(pass_rd_entry),
      .o_half_valid     (pass_half_valid),
      .o_half           (pass_half),
      .o_half_layers    (pass_half_layers),
      .o_half_routes    (pass_half_routes),
      .o_pass_done_valid_next(pass_done_valid),
      .o_pass_done      (o_pass_done)
  );

  // Ring reads and the datapath are shared, and at most one side uses them in a cycle. Both
  // sides present their read a cycle ahead, so the read leaves a register.
  logic half_valid;
  logic half;
  logic [2:0] half_layers;
  det_route_t [LLR_LANES-1:0] half_routes;
  logic ring_rd_valid_r;
  slot_t ring_rd_slot_r;
  sc_t ring_rd_sc_r;
  ring_addr_t ring_rd_entry_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ring_rd_valid_r <= 1'b0;
    end else begin
      ring_rd_valid_r <= sweep_rd_valid || pass_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_rd_claim) begin
      ring_rd_slot_r  <= pass_rd_slot;
      ring_rd_sc_r    <= pass_rd_sc;
      ring_rd_entry_r <= pass_rd_entry;
    end else if (issue) begin
      ring_rd_slot_r  <= sweep_rd_slot;
      ring_rd_sc_r    <= sweep_rd_sc;
      ring_rd_entry_r <= sweep_rd_entry;
    end
  end

  assign o_sym_rd_slot = ring_rd_slot_r;
  assign o_sym_rd_sc = ring_rd_sc_r;
  assign o_weight_rd_entry = ring_rd_entry_r;
  assign half_valid = sweep_half_valid || pass_half_valid;
  assign half = pass_half_valid ? pass_half : sweep_half;
  assign half_layers = pass_half_valid ? pass_half_layers : sweep_half_layers;
  assign half_routes = pass_half_valid ? pass_half_routes : sweep_half_routes;

  // Handshake and request outputs are registers of their own that take i_rst_n in as well. They
  // are low from the cycle in which the unit enters reset, as a gate by a registered copy of
  // i_rst_n would make them, without a gate after the register.
  logic sym_rd_valid_r;
  logic weight_rd_valid_r;
  logic sweep_done_valid_r;
  logic pass_ready_r;
  logic soft_rd_valid_r;
  logic pass_done_valid_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sym_rd_valid_r <= 1'b0;
      weight_rd_valid_r <= 1'b0;
      sweep_done_valid_r <= 1'b0;
      pass_ready_r <= i_rst_n;
      soft_rd_valid_r <= 1'b0;
      pass_done_valid_r <= 1'b0;
    end else begin
      sym_rd_valid_r <= i_rst_n && (sweep_rd_valid || pass_rd_valid);
      weight_rd_valid_r <= i_rst_n && (sweep_rd_valid || pass_rd_valid);
      sweep_done_valid_r <= i_rst_n && sweep_done_valid;
      pass_ready_r <= i_rst_n && pass_ready;
      soft_rd_valid_r <= i_rst_n && soft_rd_valid;
      pass_done_valid_r <= i_rst_n && pass_done_valid;
    end
  end

  assign o_sym_rd_valid = sym_rd_valid_r;
  assign o_weight_rd_valid = weight_rd_valid_r;
  assign o_sweep_done_valid = sweep_done_valid_r;
  assign o_pass_ready = pass_ready_r;
  assign o_soft_rd_valid = soft_rd_valid_r;
  assign o_pass_done_valid = pass_done_valid_r;

  bnc_owner_map u_owner_map (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(owner_wr_valid),
      .i_wr_slot (owner_wr_slot),
      .i_wr_sc   (owner_wr_sc),
      .i_wr_data (owner_wr_data),
      .i_rd_valid(owner_rd_valid),
      .i_rd_slot (owner_rd_slot),
      .i_rd_sc   (owner_rd_sc),
      .o_rd_data (owner_rd_data)
  );

  // start records
  bnc_cw_start u_cw_start (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(start_wr_valid),
      .i_wr_cw   (start_wr_cw),
      .i_wr_data (start_wr_data),
      .i_rd_valid(start_rd_valid),
      .i_rd_cw   (start_rd_cw),
      .o_rd_data (start_rd_data)
  );

  // s = W y, bias and effective noise
  logic lanes_valid;
  logic lanes_half;
  det_lane_t [LLR_LANES-1:0] lanes;

  bnc_detect_datapath u_datapath (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_read_valid (ring_rd_valid_r),
      .i_sym_data   (i_sym_rd_data),
      .i_weight_data(i_weight_rd_data),
      .i_prior      (prior),
      .i_half_valid (half_valid),
      .i_half       (half),
      .i_half_layers(half_layers),
      .i_half_routes(half_routes),
      .o_valid      (lanes_valid),
      .o_half       (lanes_half),
      .o_lanes      (lanes)
  );

  // pack the owned layers of a subcarrier into one or two beats
  det_lane_t [LLR_LANES-1:0] first_lanes_r;
  det_lane_t [NUM_LAYERS-1:0] layer_lanes;
  det_lane_t [NUM_LAYERS-1:0] packed_lanes;
  logic [2:0] packed_count;
  logic subcarrier_end;
  logic second_valid_r;
  det_beat_t second_beat_r;
  logic release_r;
  logic push_valid;
  logic push_ready;
  det_beat_t push_beat;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_COUNT_W-1:0] queue_count;
  logic queue_push;
  logic queue_valid;
  logic queue_pop;
  det_beat_t queue_beat;
  logic det_valid_r;
  logic det_valid_next;
  logic port_valid_r;
  det_beat_t det_data_r;
  logic det_load;

  always_ff @(posedge i_clk) begin
    if (lanes_valid && !lanes_half) begin
      first_lanes_r <= lanes;
    end
  end

  assign subcarrier_end = lanes_valid && lanes_half;
  assign layer_lanes = {lanes, first_lanes_r};

  always_comb begin
    packed_lanes = '0;
    packed_count = '0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (layer_lanes[layer].valid) begin
        packed_lanes[packed_count[1:0]] = layer_lanes[layer];
        packed_count = packed_count + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      second_valid_r <= 1'b0;
      release_r <= 1'b0;
    end else begin
      second_valid_r <= subcarrier_end && packed_count > 3'd2;
      release_r <= subcarrier_end;
    end
  end

  always_ff @(posedge i_clk) begin
    second_beat_r <= packed_lanes[NUM_LAYERS-1:LLR_LANES];
  end

  assign push_valid = (subcarrier_end && packed_count != '0) || second_valid_r;
  assign push_beat  = second_valid_r ? second_beat_r : packed_lanes[LLR_LANES-1:0];

  // The output beat is a register of its own in front of the FIFO. A beat goes straight to it
  // when it is free and the FIFO is empty, so the FIFO and the register together act as the one
  // FIFO of OUT_DEPTH beats that the reservations count.
  assign det_load = !det_valid_r || i_det_ready;
  assign queue_pop = det_load && queue_valid;
  assign queue_push = push_valid && !(det_load && queue_count == '0);
  assign out_count = queue_count + OUT_COUNT_W'(det_valid_r);

  bnc_fifo #(
      .WIDTH  ($bits(det_beat_t)),
      .DEPTH  (OUT_DEPTH),
      .USE_RAM(1'b1)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(queue_push),
      .o_push_ready(push_ready),
      .i_push_data (push_beat),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_beat),
      .o_count     (queue_count)
  );

  // the port has its own copy of the valid, apart from the one that loads the beat
  assign det_valid_next = det_load ? queue_valid || (push_valid && queue_count == '0) : det_valid_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      det_valid_r  <= 1'b0;
      port_valid_r <= 1'b0;
    end else begin
      det_valid_r  <= det_valid_next;
      port_valid_r <= i_rst_n && det_valid_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (det_load) begin
      det_data_r <= queue_valid ? queue_beat : push_beat;
    end
  end

  assign o_det_valid = port_valid_r;
  assign o_det_data  = det_data_r;

  // two beats are reserved for every issued subcarrier until it has been packed
  logic [RESERVE_W-1:0] reserved_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + (issue || pass_step ? RESERVE_W'(BEATS_PER_SC) : '0) -
          (release_r ? RESERVE_W'(BEATS_PER_SC) : '0);
    end
  end

  assign room = RESERVE_W'(out_count) + reserved_r + RESERVE_W'(BEATS_PER_SC) <=
      RESERVE_W'(OUT_DEPTH);

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n) queue_push |-> push_ready);
  assert property (@(posedge i_clk) disable iff (!rst_n) out_count <= OUT_COUNT_W'(OUT_DEPTH));
  assert property (@(posedge i_clk) disable iff (!rst_n) port_valid_r == det_valid_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) sym_rd_valid_r == ring_rd_valid_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) !(issue && pass_step));
  assert property (@(posedge i_clk) disable iff (!rst_n) !(issue && pass_rd_claim));
  assert property (@(posedge i_clk) disable iff (!rst_n) !(sweep_half_valid && pass_half_valid));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(subcarrier_end && packed_count != '0 && second_valid_r));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      release_r |-> reserved_r >= RESERVE_W'(BEATS_PER_SC));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_det_valid && !i_det_ready |=> o_det_valid && $stable(
      o_det_data
  ));
  assert property (@(posedge i_clk) disable iff (!rst_n) o_det_valid |-> o_det_data[0].valid);

endmodule
