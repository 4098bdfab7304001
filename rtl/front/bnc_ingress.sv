module bnc_ingress
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic [NUM_ANT-1:0] i_ant_tvalid,
    input logic [NUM_ANT-1:0][31:0] i_ant_tdata,
    input logic [NUM_ANT-1:0] i_ant_tuser,
    output logic [NUM_ANT-1:0] o_ant_tready,
    input logic i_armed_valid,
    input frame_cfg_t i_armed_cfg,
    input logic i_start_room,
    output logic o_armed_take,
    output frame_event_t o_event,
    output logic o_pilot_valid,
    output logic [ANT_W-1:0] o_pilot_antenna,
    output sc_t o_pilot_sc,
    output iq_t o_pilot_data,
    output logic o_pilot_last,
    output frame_cfg_t o_pilot_cfg,
    output logic o_store_valid,
    output slot_t o_store_slot,
    output logic [ANT_W-1:0] o_store_antenna,
    output sc_t o_store_sc,
    output iq_t o_store_data,
    output slot_mark_t [NUM_SLOTS-1:0] o_slot_marks
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  // The antenna ready follows the reset input at once, and otherwise a reset
  // copy of its own, so that it does not wait for the unit's reset tree.
  logic port_stage_rst_n;
  logic [NUM_ANT-1:0] ant_tready;

  bnc_reset_stage u_port_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (port_stage_rst_n)
  );

  assign o_ant_tready = ant_tready & {NUM_ANT{port_stage_rst_n && i_rst_n}};

  localparam int DESC_W = $bits(symbol_desc_t);
  localparam int TAG_W = $bits(block_tag_t);

  // event sources, in priority order
  typedef enum logic [2:0] {
    SOURCE_CUT,
    SOURCE_START,
    SOURCE_PILOT,
    SOURCE_SYMBOL,
    SOURCE_END,
    SOURCES
  } source_e;

  // frame alignment and time buffers
  word_addr_t [NUM_ANT-1:0] read_word;
  logic [NUM_ANT-1:0] write_valid;
  word_addr_t [NUM_ANT-1:0] write_addr;
  logic [NUM_ANT-1:0][127:0] write_data;
  logic [NUM_ANT-1:0] write_done;
  logic desc_push_valid;
  logic desc_push_ready;
  symbol_desc_t desc_push;
  logic cut;
  frame_cfg_t cut_cfg;
  logic [SYMBOL_W-1:0] cut_symbols;
  logic start;
  logic start_drop;
  logic start_refused;
  frame_cfg_t start_cfg;

  // reader and transform
  logic desc_valid;
  logic desc_ready;
  symbol_desc_t desc;
  logic read_valid;
  logic [ANT_W-1:0] read_antenna;
  logic [BUFFER_ADDR_W-1:0] read_addr;
  logic [127:0] read_data;
  logic tag_push_valid;
  logic tag_push_ready;
  block_tag_t tag_push;
  logic tag_valid;
  logic tag_pop;
  block_tag_t tag;
  logic fft_in_valid;
  logic fft_in_first;
  logic signed [INGRESS_IN_W-1:0] fft_in_re;
  logic signed [INGRESS_IN_W-1:0] fft_in_im;
  logic fft_out_valid;
  logic fft_out_first;
  logic signed [INGRESS_OUT_W-1:0] fft_out_re;
  logic signed [INGRESS_OUT_W-1:0] fft_out_im;

  // events
  logic symbol_done;
  logic frame_end;
  logic pilot_done;
  block_tag_t done_tag;
  logic [SOURCES-1:0] pending_r;
  frame_event_t [SOURCES-1:0] pending_event_r;
  frame_event_t [SOURCES-1:0] new_event;
  logic [SOURCES-1:0] raise;
  logic [SOURCES-1:0] grant;
  frame_event_t event_r;

  bnc_ingress_frame u_frame (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_enable       (i_enable),
      .i_ant_tvalid   (i_ant_tvalid),
      .i_ant_tdata    (i_ant_tdata),
      .i_ant_tuser    (i_ant_tuser),
      .o_ant_tready   (ant_tready),
      .i_armed_valid  (i_armed_valid),
      .i_armed_cfg    (i_armed_cfg),
      .i_start_room   (i_start_room),
      .o_armed_take   (o_armed_take),
      .i_read_word    (read_word),
      .o_write_valid  (write_valid),
      .o_write_addr   (write_addr),
      .o_write_data   (write_data),
      .i_write_done   (write_done),
      .o_desc_valid   (desc_push_valid),
      .i_desc_ready   (desc_push_ready),
      .o_desc         (desc_push),
      .o_cut          (cut),
      .o_cut_cfg      (cut_cfg),
      .o_cut_symbols  (cut_symbols),
      .o_start        (start),
      .o_start_drop   (start_drop),
      .o_start_refused(start_refused),
      .o_start_cfg    (start_cfg)
  );

  bnc_ingress_buffer u_buffer (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_write_valid (write_valid),
      .i_write_addr  (write_addr),
      .i_write_data  (write_data),
      .o_write_done  (write_done),
      .i_read_valid  (read_valid),
      .i_read_antenna(read_antenna),
      .i_read_addr   (read_addr),
      .o_read_data   (read_data)
  );

  bnc_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(SYMBOL_QUEUE_DEPTH)
  ) u_symbol_queue (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(desc_push_valid),
      .o_push_ready(desc_push_ready),
      .i_push_data (desc_push),
      .o_pop_valid (desc_valid),
      .i_pop_ready (desc_ready),
      .o_pop_data  (desc),
      .o_count     ()
  );

  bnc_ingress_reader u_reader (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_desc_valid  (desc_valid),
      .o_desc_ready  (desc_ready),
      .i_desc        (desc),
      .o_read_valid  (read_valid),
      .o_read_antenna(read_antenna),
      .o_read_addr   (read_addr),
      .i_read_data   (read_data),
      .o_read_word   (read_word),
      .o_tag_valid   (tag_push_valid),
      .o_tag         (tag_push),
      .o_fft_valid   (fft_in_valid),
      .o_fft_first   (fft_in_first),
      .o_fft_re      (fft_in_re),
      .o_fft_im      (fft_in_im)
  );

  bnc_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(BLOCK_QUEUE_DEPTH)
  ) u_block_queue (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(tag_push_valid),
      .o_push_ready(tag_push_ready),
      .i_push_data (tag_push),
      .o_pop_valid (tag_valid),
      .i_pop_ready (tag_pop),
      .o_pop_data  (tag),
      .o_count     ()
  );

  bnc_fft #(
      .LOG2_MAX(FFT_LOG2_MAX),
      .IN_W    (INGRESS_IN_W),
      .GROW    (INGRESS_GROW),
      .SCALE   (INGRESS_SCALE)
  ) u_fft (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(fft_in_valid),
      .i_first(fft_in_first),
      .i_re   (fft_in_re),
      .i_im   (fft_in_im),
      .o_valid(fft_out_valid),
      .o_first(fft_out_first),
      .o_re   (fft_out_re),
      .o_im   (fft_out_im)
  );

  bnc_ingress_output u_output (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_fft_valid    (fft_out_valid),
      .i_fft_first    (fft_out_first),
      .i_fft_re       (fft_out_re),
      .i_fft_im       (fft_out_im),
      .i_tag_valid    (tag_valid),
      .i_tag          (tag),
      .o_tag_pop      (tag_pop),
      .o_store_valid  (o_store_valid),
      .o_store_slot   (o_store_slot),
      .o_store_antenna(o_store_antenna),
      .o_store_sc     (o_store_sc),
      .o_store_data   (o_store_data),
      .o_pilot_valid  (o_pilot_valid),
      .o_pilot_antenna(o_pilot_antenna),
      .o_pilot_sc     (o_pilot_sc),
      .o_pilot_data   (o_pilot_data),
      .o_pilot_last   (o_pilot_last),
      .o_pilot_cfg    (o_pilot_cfg),
      .o_symbol_done  (symbol_done),
      .o_frame_end    (frame_end),
      .o_pilot_done   (pilot_done),
      .o_done_tag     (done_tag),
      .o_slot_marks   (o_slot_marks)
  );

  // events wait in one register per source and leave one a cycle
  always_comb begin
    new_event = '0;
    for (int source = 0; source < SOURCES; source++) begin
      new_event[source].valid = 1'b1;
    end
    new_event[SOURCE_CUT].kind = EVENT_FRAME_CUT;
    new_event[SOURCE_CUT].cfg = cut_cfg;
    new_event[SOURCE_CUT].symbol = cut_symbols;
    if (start_drop) begin
      new_event[SOURCE_START].kind = EVENT_FRAME_DROP;
    end else if (start_refused) begin
      new_event[SOURCE_START].kind = EVENT_FRAME_REFUSED;
      new_event[SOURCE_START].cfg  = start_cfg;
    end else begin
      new_event[SOURCE_START].kind = EVENT_FRAME_START;
      new_event[SOURCE_START].cfg  = start_cfg;
    end
    new_event[SOURCE_PILOT].kind = EVENT_PILOT_DONE;
    new_event[SOURCE_PILOT].cfg = done_tag.cfg;
    new_event[SOURCE_PILOT].overflow = done_tag.overflow_count != '0;
    new_event[SOURCE_PILOT].overflow_count = done_tag.overflow_count;
    new_event[SOURCE_SYMBOL].kind = EVENT_SYMBOL_DONE;
    new_event[SOURCE_SYMBOL].cfg = done_tag.cfg;
    new_event[SOURCE_SYMBOL].symbol = done_tag.symbol;
    new_event[SOURCE_SYMBOL].slot = done_tag.slot;
    new_event[SOURCE_SYMBOL].overflow = done_tag.overflow_count != '0;
    new_event[SOURCE_SYMBOL].overflow_count = done_tag.overflow_count;
    new_event[SOURCE_END].kind = EVENT_FRAME_END;
    new_event[SOURCE_END].cfg = done_tag.cfg;
    new_event[SOURCE_END].symbol = done_tag.symbol;
  end

  assign raise = {frame_end, symbol_done, pilot_done, start, cut};

  always_comb begin
    grant = '0;
    for (int source = int'(SOURCES) - 1; source >= 0; source--) begin
      if (pending_r[source]) begin
        grant = '0;
        grant[source] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r <= '0;
      event_r.valid <= 1'b0;
    end else begin
      pending_r <= (pending_r & ~grant) | raise;
      event_r.valid <= |grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (raise[source]) begin
        pending_event_r[source] <= new_event[source];
      end
    end
    for (int source = 0; source < SOURCES; source++) begin
      if (grant[source]) begin
        event_r.kind <= pending_event_r[source].kind;
        event_r.cfg <= pending_event_r[source].cfg;
        event_r.symbol <= pending_event_r[source].symbol;
        event_r.slot <= pending_event_r[source].slot;
        event_r.overflow <= pending_event_r[source].overflow;
        event_r.overflow_count <= pending_event_r[source].overflow_count;
      end
    end
  end

  assign o_event = event_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n) pilot_done |-> done_tag.antenna == ANT_W'(NUM_ANT - 1));

  assert property (@(posedge i_clk) disable iff (!rst_n) frame_end |-> done_tag.last && symbol_done);

  for (genvar source = 0; source < SOURCES; source++) begin : g_event_check
    assert property (@(posedge i_clk) disable iff (!rst_n) raise[source] |-> !pending_r[source] || grant[source]);
  end

  assert property (@(posedge i_clk) disable iff (!rst_n) tag_push_valid |-> tag_push_ready);

endmodule
