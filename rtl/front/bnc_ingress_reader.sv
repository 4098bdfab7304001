module bnc_ingress_reader
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_desc_valid,
    output logic                             o_desc_ready,
    input  symbol_desc_t                     i_desc,
    output logic                             o_read_valid,
    output logic         [        ANT_W-1:0] o_read_antenna,
    output logic         [BUFFER_ADDR_W-1:0] o_read_addr,
    input  logic         [            127:0] i_read_data,
    output word_addr_t   [      NUM_ANT-1:0] o_read_word,
    output logic                             o_tag_valid,
    output block_tag_t                       o_tag,
    output logic                             o_fft_valid,
    output logic                             o_fft_first,
    output logic signed  [ INGRESS_IN_W-1:0] o_fft_re,
    output logic signed  [ INGRESS_IN_W-1:0] o_fft_im
);

  localparam int READ_LATENCY = 2;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_GAP,
    STATE_READ
  } state_e;

  state_e state_r;
  symbol_desc_t desc_r;
  logic [ANT_W-1:0] antenna_r;
  logic [8:0] word_r;
  logic [1:0] lane_r;
  slot_t slot_r;
  logic pilot_before_r;
  logic [11:0] points_before_r;
  logic [11:0] gap_r;
  word_addr_t [NUM_ANT-1:0] read_word_r;
  logic [READ_LATENCY-1:0] sample_valid_r;
  logic [READ_LATENCY-1:0] sample_first_r;
  logic [READ_LATENCY-1:0][1:0] sample_lane_r;
  logic fft_valid_r;
  logic fft_first_r;
  logic signed [INGRESS_IN_W-1:0] fft_re_r;
  logic signed [INGRESS_IN_W-1:0] fft_im_r;

  logic [8:0] last_word;
  logic reading;
  logic block_end;
  logic symbol_end;
  logic load;
  logic needs_gap;
  logic [11:0] next_points;
  logic [31:0] sample;

  assign last_word = 9'((fft_points(desc_r.cfg.fft_size) >> 2) - 1'b1);
  assign reading = state_r == STATE_READ;
  assign block_end = reading && lane_r == 2'd3 && word_r == last_word;
  assign symbol_end = block_end && antenna_r == ANT_W'(NUM_ANT - 1);

  // a pilot straight after a pilot waits out the previous block, so that the
  // pilot reorder banks and the estimator see one pilot block at a time
  assign next_points = fft_points(i_desc.cfg.fft_size);
  assign needs_gap = i_desc.symbol == '0 && pilot_before_r;
  assign load = i_desc_valid && (state_r == STATE_IDLE || symbol_end);
  assign o_desc_ready = load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      antenna_r <= '0;
      word_r <= '0;
      lane_r <= '0;
      slot_r <= '0;
      pilot_before_r <= 1'b0;
      points_before_r <= '0;
      gap_r <= '0;
      read_word_r <= '0;
    end else begin
      if (reading) begin
        lane_r <= lane_r + 1'b1;
        if (lane_r == 2'd3) begin
          word_r <= word_r + 1'b1;
          if (block_end) begin
            word_r <= '0;
            antenna_r <= antenna_r + 1'b1;
          end
        end
        if (lane_r == 2'd0) begin
          read_word_r[antenna_r] <= desc_r.base + word_addr_t'(word_r) + 1'b1;
        end
      end
      if (symbol_end && !load) begin
        state_r <= STATE_IDLE;
      end
      if (state_r == STATE_GAP) begin
        gap_r <= gap_r - 1'b1;
        if (gap_r == 12'd1) begin
          state_r <= STATE_READ;
        end
      end
      if (load) begin
        antenna_r <= '0;
        word_r <= '0;
        lane_r <= '0;
        pilot_before_r <= i_desc.symbol == '0;
        points_before_r <= next_points;
        if (needs_gap) begin
          state_r <= STATE_GAP;
          gap_r   <= points_before_r;
        end else begin
          state_r <= STATE_READ;
        end
      end
      if (reading && word_r == '0 && lane_r == 2'd0 && antenna_r == ANT_W'(NUM_ANT - 1) &&
          desc_r.symbol != '0) begin
        slot_r <= slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      desc_r <= i_desc;
    end
  end

  // one word read every four cycles
  assign o_read_valid = reading && lane_r == 2'd0;
  assign o_read_antenna = antenna_r;
  assign o_read_addr = BUFFER_ADDR_W'(desc_r.base + word_addr_t'(word_r));
  assign o_read_word = read_word_r;

  // block tag at the first word of every antenna block
  assign o_tag_valid = reading && word_r == '0 && lane_r == 2'd0;
  assign o_tag.cfg = desc_r.cfg;
  assign o_tag.symbol = desc_r.symbol;
  assign o_tag.antenna = antenna_r;
  assign o_tag.slot = slot_r;
  assign o_tag.overflow_count = desc_r.overflow_count;
  assign o_tag.last = desc_r.last;

  // samples leave the word two cycles after its read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= '0;
      sample_first_r <= '0;
      fft_valid_r <= 1'b0;
      fft_first_r <= 1'b0;
    end else begin
      sample_valid_r <= {sample_valid_r[READ_LATENCY-2:0], reading};
      sample_first_r <= {sample_first_r[READ_LATENCY-2:0], reading && word_r == '0 && lane_r == '0};
      fft_valid_r <= sample_valid_r[READ_LATENCY-1];
      fft_first_r <= sample_first_r[READ_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    sample_lane_r <= {sample_lane_r[READ_LATENCY-2:0], lane_r};
  end

  assign sample = i_read_data[32*sample_lane_r[READ_LATENCY-1]+:32];

  always_ff @(posedge i_clk) begin
    fft_re_r <= INGRESS_IN_W'($signed(sample[15:0])) <<< INGRESS_FRAC;
    fft_im_r <= INGRESS_IN_W'($signed(sample[31:16])) <<< INGRESS_FRAC;
  end

  assign o_fft_valid = fft_valid_r;
  assign o_fft_first = fft_first_r;
  assign o_fft_re = fft_re_r;
  assign o_fft_im = fft_im_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_valid |=> !o_read_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == STATE_GAP |-> gap_r != '0);

endmodule
