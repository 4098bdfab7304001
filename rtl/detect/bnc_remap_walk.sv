module bnc_remap_walk
  import bnc_pkg::*;
  import bnc_remap_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_stream_valid,
    output logic                         o_stream_ready,
    input  remap_stream_t                i_stream,
    output logic                         o_fetch,
    output logic          [   ROW_W-1:0] o_fetch_row,
    input  logic          [ROW_BITS-1:0] i_fetch_data,
    output logic                         o_buffer_done,
    output logic          [BUFFER_W-1:0] o_buffer_done_id,
    input  logic                         i_credit,
    output logic                         o_valid,
    output logic          [         3:0] o_bits,
    output extrinsic_t    [  QM_MAX-1:0] o_extrinsic,
    output remap_tag_t                   o_tag
);

  typedef struct packed {
    logic [BG_COL_W-1:0] column;
    logic [CHUNK_W-1:0]  chunk;
  } fetch_position_t;

  remap_stream_t stream_r;
  logic active_r;
  logic [COLUMN_W-1:0] remaining_r;
  logic first_r;
  slot_t slot_r;
  sc_t sc_r;
  logic [LAYER_W-1:0] layer_r;
  logic [1:0] range_r;
  logic [QM_MAX-1:0] used;
  logic load;
  logic step;
  logic last_step;

  // per symbol bit: buffer position, next chunk to fetch, two-chunk queue
  cb_position_t [QM_MAX-1:0] position_r;
  fetch_position_t [QM_MAX-1:0] fetch_r;
  logic [QM_MAX-1:0][1:0][CHUNK_BITS-1:0] queue_r;
  logic [QM_MAX-1:0][1:0] count_r;
  logic [QM_MAX-1:0] head_r;
  logic [QM_MAX-1:0] inflight_r;
  logic [QM_MAX-1:0] ready;
  logic [QM_MAX-1:0] empty_need;
  logic [QM_MAX-1:0] need;
  logic [QM_MAX-1:0] pop;
  logic [QM_MAX-1:0] push;
  logic [2:0] fetch_stream;
  logic fetch_any;
  logic [2:0] return_stream_r;
  logic [CHUNK_W-1:0] return_chunk_r;
  logic return_r;
  logic [CHUNK_BITS-1:0] return_data;
  logic [NUM_LAYERS-1:0] above;
  logic [LAYER_W-1:0] lowest_layer;
  logic [LAYER_W-1:0] next_above;
  logic unused_stream;

  always_comb begin
    for (int j = 0; j < QM_MAX; j++) begin
      used[j] = 4'(j) < stream_r.bits;
    end
  end

  // a new stream loads once no fetch of the old one is returning
  assign o_stream_ready = i_rst_n && !active_r && !return_r;
  assign load = i_stream_valid && o_stream_ready;

  // fetch choice, an empty queue first
  always_comb begin
    for (int j = 0; j < QM_MAX; j++) begin
      need[j] = active_r && used[j] && (2'(count_r[j]) + 2'(inflight_r[j]) < 2'd2);
      empty_need[j] = need[j] && count_r[j] == 2'd0 && !inflight_r[j];
    end
    fetch_stream = '0;
    fetch_any = 1'b0;
    for (int j = QM_MAX - 1; j >= 0; j--) begin
      if (need[j]) begin
        fetch_stream = 3'(j);
        fetch_any = 1'b1;
      end
    end
    for (int j = QM_MAX - 1; j >= 0; j--) begin
      if (empty_need[j]) begin
        fetch_stream = 3'(j);
      end
    end
  end

  assign o_fetch = fetch_any;
  assign o_fetch_row = ROW_W'(stream_r.buffer) * ROW_W'(BG_COLS_MAX) +
      ROW_W'(fetch_r[fetch_stream].column);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_r <= 1'b0;
    end else begin
      return_r <= fetch_any;
    end
  end

  always_ff @(posedge i_clk) begin
    return_stream_r <= fetch_stream;
    return_chunk_r  <= fetch_r[fetch_stream].chunk;
  end

  assign return_data = i_fetch_data[return_chunk_r*CHUNK_BITS+:CHUNK_BITS];

  // a step needs the head chunk of every bit in use
  always_comb begin
    for (int j = 0; j < QM_MAX; j++) begin
      ready[j] = !used[j] || count_r[j] != 2'd0;
    end
  end

  assign step = active_r && (&ready) && i_credit;
  assign last_step = step && remaining_r == COLUMN_W'(1);

  always_comb begin
    for (int j = 0; j < QM_MAX; j++) begin
      push[j] = return_r && return_stream_r == 3'(j);
      pop[j] = step && used[j] &&
          (position_r[j].offset[3:0] == 4'hF ||
           position_r[j].offset == OFFSET_W'(stream_r.lift - 1'b1));
    end
  end

  // queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      inflight_r <= '0;
      head_r <= '0;
    end else if (load) begin
      count_r <= '0;
      inflight_r <= '0;
      head_r <= '0;
    end else begin
      for (int j = 0; j < QM_MAX; j++) begin
        inflight_r[j] <= fetch_any && fetch_stream == 3'(j);
        count_r[j] <= count_r[j] + 2'(push[j]) - 2'(pop[j]);
        if (pop[j]) begin
          head_r[j] <= !head_r[j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < QM_MAX; j++) begin
      if (push[j]) begin
        queue_r[j][head_r[j]^(count_r[j]!=2'd0)] <= return_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      for (int j = 0; j < QM_MAX; j++) begin
        position_r[j] <= i_stream.start[j];
        fetch_r[j] <= '{
            column: i_stream.start[j].column,
            chunk: i_stream.start[j].offset[OFFSET_W-1-:CHUNK_W]
        };
      end
    end else begin
      for (int j = 0; j < QM_MAX; j++) begin
        if (step) begin
          if (position_r[j].offset == OFFSET_W'(stream_r.lift - 1'b1)) begin
            position_r[j].offset <= '0;
            position_r[j].column <= position_r[j].column == stream_r.nb - 1'b1 ? '0 :
                position_r[j].column + 1'b1;
          end else begin
            position_r[j].offset <= position_r[j].offset + 1'b1;
          end
        end
        if (fetch_any && fetch_stream == 3'(j)) begin
          if ({1'b0, fetch_r[j].chunk + 1'b1, 4'h0} < 8'(stream_r.lift) && fetch_r[j].chunk != '1) begin
            fetch_r[j].chunk <= fetch_r[j].chunk + 1'b1;
          end else begin
            fetch_r[j].chunk <= '0;
            fetch_r[j].column <= fetch_r[j].column == stream_r.nb - 1'b1 ? '0 :
                fetch_r[j].column + 1'b1;
          end
        end
      end
    end
  end

  // resource element order: layer in the mask, subcarrier in the ranges, symbol
  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      above[layer] = stream_r.layer_mask[layer] && LAYER_W'(layer) > layer_r;
    end
    lowest_layer = '0;
    next_above   = '0;
    for (int layer = NUM_LAYERS - 1; layer >= 0; layer--) begin
      if (stream_r.layer_mask[layer]) begin
        lowest_layer = LAYER_W'(layer);
      end
      if (above[layer]) begin
        next_above = LAYER_W'(layer);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (load) begin
      active_r <= 1'b1;
    end else if (last_step) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      stream_r <= i_stream;
      remaining_r <= i_stream.columns;
      first_r <= 1'b1;
      slot_r <= i_stream.slot;
      sc_r <= i_stream.sc;
      layer_r <= i_stream.layer;
      range_r <= i_stream.range;
    end else if (step) begin
      remaining_r <= remaining_r - 1'b1;
      first_r <= 1'b0;
      if (above != '0) begin
        layer_r <= next_above;
      end else begin
        layer_r <= lowest_layer;
        if (sc_r != stream_r.ranges[range_r].last) begin
          sc_r <= sc_r + 1'b1;
        end else if (range_r != stream_r.last_range) begin
          range_r <= range_r + 1'b1;
          sc_r <= stream_r.ranges[range_r+1'b1].first;
        end else begin
          range_r <= '0;
          sc_r <= stream_r.ranges[0].first;
          slot_r <= slot_r + 1'b1;
        end
      end
    end
  end

  // outputs
  assign o_valid = step;
  assign o_bits  = stream_r.bits;
  always_comb begin
    for (int j = 0; j < QM_MAX; j++) begin
      o_extrinsic[j] = used[j] ? queue_r[j][head_r[j]][position_r[j].offset[3:0]*APP_W+:APP_W] : '0;
    end
  end
  assign o_tag = '{
          first: first_r,
          last: remaining_r == COLUMN_W'(1),
          cw: stream_r.cw,
          job: stream_r.job,
          slot: slot_r,
          sc: sc_r,
          layer: layer_r
      };

  assign o_buffer_done = last_step;
  assign o_buffer_done_id = stream_r.buffer;

  assign unused_stream = ^stream_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_stream.columns != '0);

  for (genvar j = 0; j < QM_MAX; j++) begin : g_queue_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[j] <= 2'd2);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[j] |-> count_r[j] < 2'd2 || pop[j]);
  end

endmodule
