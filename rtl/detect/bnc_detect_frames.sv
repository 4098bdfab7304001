module bnc_detect_frames
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  frame_event_t                          i_event,
    input  weight_progress_t                      i_weight_progress,
    output logic                                  o_head_valid,
    output slot_t                                 o_head_slot,
    output logic             [ SYMBOL_W-1:0]      o_head_symbol,
    output frame_id_t                             o_head_frame,
    output sc_t                                   o_head_num_sc,
    output logic             [          2:0]      o_head_layers,
    input  logic                                  i_head_pop,
    output logic                                  o_weight_known,
    output logic                                  o_weight_complete,
    output ring_addr_t                            o_weight_base,
    output sc_t                                   o_weight_written,
    input  frame_id_t                             i_pass_frame,
    output logic                                  o_pass_known,
    output ring_addr_t                            o_pass_base,
    output logic             [NUM_SLOTS-1:0][2:0] o_slot_layers,
    input  slot_mark_t       [NUM_SLOTS-1:0]      i_slot_marks,
    output slot_record_t     [NUM_SLOTS-1:0]      o_slot_records
);

  localparam int RECORDS = 16;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int QUEUE_DEPTH = NUM_SLOTS;

  typedef struct packed {
    slot_t               slot;
    logic [SYMBOL_W-1:0] symbol;
    frame_id_t           frame_id;
    sc_t                 num_sc;
    logic [2:0]          layers;
  } symbol_entry_t;

  typedef struct packed {
    frame_id_t  frame_id;
    ring_addr_t base;
    logic       complete;
  } weight_record_t;

  // symbol queue
  symbol_entry_t push_entry;
  symbol_entry_t head_entry;
  logic push_ready;
  logic symbol_done;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  assign symbol_done = i_event.valid && i_event.kind == EVENT_SYMBOL_DONE;
  assign push_entry = '{
          slot: i_event.slot,
          symbol: i_event.symbol,
          frame_id: i_event.cfg.frame_id,
          num_sc: i_event.cfg.num_sc,
          layers: i_event.cfg.num_layers
      };

  bnc_fifo #(
      .WIDTH  ($bits(symbol_entry_t)),
      .DEPTH  (QUEUE_DEPTH),
      .USE_RAM(1'b0)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(symbol_done),
      .o_push_ready(push_ready),
      .i_push_data (push_entry),
      .o_pop_valid (o_head_valid),
      .i_pop_ready (i_head_pop),
      .o_pop_data  (head_entry),
      .o_count     (queue_count)
  );

  assign o_head_slot   = head_entry.slot;
  assign o_head_symbol = head_entry.symbol;
  assign o_head_frame  = head_entry.frame_id;
  assign o_head_num_sc = head_entry.num_sc;
  assign o_head_layers = head_entry.layers;

  // weight records
  weight_progress_t progress_r;
  logic previous_valid_r;
  frame_id_t previous_frame_r;
  ring_addr_t previous_base_r;
  sc_t previous_written_r;
  logic [RECORDS-1:0] record_valid_r;
  weight_record_t [RECORDS-1:0] records_r;
  logic [RECORD_W-1:0] next_record_r;
  logic new_frame;
  logic [RECORDS-1:0] progress_hit;
  logic [RECORDS-1:0] start_hit;
  logic [RECORDS-1:0] head_hit;
  logic [RECORDS-1:0] pass_hit;
  logic frame_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      progress_r <= '0;
      previous_valid_r <= 1'b0;
      previous_frame_r <= '0;
      previous_base_r <= '0;
      previous_written_r <= '0;
    end else begin
      progress_r <= i_weight_progress;
      previous_valid_r <= progress_r.valid;
      previous_frame_r <= progress_r.frame_id;
      previous_base_r <= progress_r.base;
      previous_written_r <= progress_r.written;
    end
  end

  assign new_frame = progress_r.valid && (!previous_valid_r ||
      progress_r.frame_id != previous_frame_r || progress_r.base != previous_base_r ||
      (progress_r.written == sc_t'(1) && previous_written_r != sc_t'(1)));
  assign frame_start = i_event.valid && i_event.kind == EVENT_FRAME_START;

  always_comb begin
    for (int record = 0; record < RECORDS; record++) begin
      progress_hit[record] = record_valid_r[record] &&
          records_r[record].frame_id == progress_r.frame_id;
      start_hit[record] = record_valid_r[record] &&
          records_r[record].frame_id == i_event.cfg.frame_id;
      head_hit[record] = record_valid_r[record] && records_r[record].frame_id == o_head_frame;
      pass_hit[record] = record_valid_r[record] && records_r[record].frame_id == i_pass_frame;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r <= '0;
      next_record_r  <= '0;
    end else begin
      if (frame_start) begin
        record_valid_r <= record_valid_r & ~start_hit;
      end
      if (new_frame && progress_hit == '0) begin
        record_valid_r[next_record_r] <= 1'b1;
        next_record_r <= next_record_r + 1'b1;
      end
    end
  end

  // a reused identifier overwrites its own record
  always_ff @(posedge i_clk) begin
    if (new_frame && progress_hit == '0) begin
      records_r[next_record_r] <= '{
          frame_id: progress_r.frame_id,
          base: progress_r.base,
          complete: progress_r.complete
      };
    end
    for (int record = 0; record < RECORDS; record++) begin
      if (progress_r.valid && progress_hit[record]) begin
        if (new_frame) begin
          records_r[record].base <= progress_r.base;
        end
        records_r[record].complete <= progress_r.complete;
      end
    end
  end

  // head frame lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_weight_known <= 1'b0;
      o_weight_complete <= 1'b0;
      o_weight_base <= '0;
      o_weight_written <= '0;
    end else begin
      o_weight_known <= o_head_valid && head_hit != '0;
      o_weight_complete <= 1'b0;
      o_weight_base <= '0;
      for (int record = 0; record < RECORDS; record++) begin
        if (head_hit[record]) begin
          o_weight_complete <= records_r[record].complete;
          o_weight_base <= records_r[record].base;
        end
      end
      if (progress_r.valid && progress_r.frame_id == o_head_frame) begin
        o_weight_written <= progress_r.written;
      end else begin
        o_weight_written <= '0;
      end
    end
  end

  // weight base of a pass's frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pass_known <= 1'b0;
    end else begin
      o_pass_known <= pass_hit != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pass_base <= '0;
    for (int record = 0; record < RECORDS; record++) begin
      if (pass_hit[record]) begin
        o_pass_base <= records_r[record].base;
      end
    end
  end

  // layer count of the frame that holds each ring slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slot_layers <= '0;
    end else if (symbol_done) begin
      o_slot_layers[i_event.slot] <= i_event.cfg.num_layers;
    end
  end

  // symbol and number number that each ring slot holds, as the sweep will expect them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slot_records <= '0;
    end else if (symbol_done) begin
      o_slot_records[i_event.slot] <= '{
          frame_id: i_event.cfg.frame_id,
          symbol: i_event.symbol,
          number: i_slot_marks[i_event.slot].number
      };
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !symbol_done || push_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      symbol_done |-> i_slot_marks[i_event.slot].number[SLOT_W-1:0] == i_event.slot);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pass_hit));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(head_hit));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(progress_hit));

endmodule
