module bnc_gram
  import bnc_pkg::*;
  import bnc_weights_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input chan_frame_t i_chan_frame,
    output logic o_chan_rd_valid,
    output ring_addr_t o_chan_rd_entry,
    input chan_entry_t i_chan_rd_data,
    input logic [NOISE_VAR_W-1:0] i_chan_rd_noise_var,
    output logic o_chan_release,
    input logic [15:0] i_noise_floor,
    output logic o_qr_valid,
    input logic i_qr_ready,
    output qr_in_t o_qr_data,
    output logic o_h_valid,
    input logic i_h_ready,
    output h_pass_t o_h_data
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  // The port handshakes are gated by a copy of the reset stage that drives
  // nothing else, because the rst_n tree is too slow for the output budget.
  logic port_rst_n;

  bnc_reset_stage u_port_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (port_rst_n)
  );

  localparam int FRAME_DEPTH = 8;
  localparam int QR_DEPTH = 3;
  localparam int H_DEPTH = 2;
  localparam int PENDING_DEPTH = 128;
  localparam int LANES = 5;
  localparam int ENTRIES = 10;
  localparam int PRODUCT_W = 2 * CHAN_W;
  localparam int TOTAL_W = DIAG_RAW_W + NOISE_VAR_FRAC + 1;
  localparam int POSITION_W = $clog2(TOTAL_W + 1);
  localparam int WIDE_W = 64;

  // exponent m from -4 to 17, so a is shifted by MANT_FRAC - 2m from -13 to 29 and h by
  // MANT_FRAC - m from 4 to 25
  localparam int EXP_MIN = -4;
  localparam int EXP_MAX = (TOTAL_W - 1 - 7) >>> 1;
  localparam int LEFT_W = $clog2(MANT_FRAC - 2 * EXP_MIN + 1);
  localparam int RIGHT_W = $clog2(2 * EXP_MAX - MANT_FRAC + 1);
  localparam int SHIFT_W = (LEFT_W > RIGHT_W ? LEFT_W : RIGHT_W) + 1;

  // phases of the read port, a-path reads at 0 and h-path reads at 4
  localparam logic [2:0] A_DECIDE = 3'd7;
  localparam logic [2:0] A_CAPTURE = 3'd2;
  localparam logic [2:0] H_DECIDE = 3'd3;
  localparam logic [2:0] H_CAPTURE = 3'd6;
  localparam int A_PIPE = 16;

  // steps start in phase 3, entries 0 to 4 complete in phase 0 and entries 5 to 9 in phase 4
  localparam int STEP_PHASE = 3;
  localparam logic [2:0] FIRST_COMPLETE = 3'd0;
  localparam logic [2:0] SECOND_COMPLETE = 3'd4;

  // gram entries in lane order, two per lane
  localparam int ROW_OF[ENTRIES] = '{0, 1, 2, 3, 0, 0, 0, 1, 1, 2};
  localparam int COLUMN_OF[ENTRIES] = '{0, 1, 2, 3, 1, 2, 3, 2, 3, 3};

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PRODUCT_W:0] term_t;
  typedef logic signed [GRAM_W-1:0] gram_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [MANT_W-1:0] mant_t;

  typedef struct packed {
    frame_id_t  frame_id;
    ring_addr_t base;
    sc_t        num_sc;
    logic [2:0] num_layers;
  } frame_t;

  typedef struct packed {
    weight_tag_t tag;
    ring_addr_t  entry;
    logic [2:0]  num_layers;
  } a_meta_t;

  typedef struct packed {
    weight_tag_t             tag;
    ring_addr_t              entry;
    logic [2:0]              num_layers;
    logic signed [EXP_W-1:0] exponent;
    logic [MANT_W-1:0]       noise_var;
  } pending_t;

  function automatic ring_addr_t ring_add(ring_addr_t base, sc_t offset);
    logic [RING_W:0] sum;
    sum = {1'b0, base} + (RING_W + 1)'(offset);
    if (sum >= (RING_W + 1)'(RING_ENTRIES)) begin
      sum = sum - (RING_W + 1)'(RING_ENTRIES);
    end
    return sum[RING_W-1:0];
  endfunction

  // value 2^shift, rounded half up, saturated to a signed mantissa
  function automatic mant_t scale_saturate(wide_t value, int shift);
    wide_t scaled;
    wide_t limit;
    wide_t half;
    limit = WIDE_W'({1'b0, {(MANT_W - 1) {1'b1}}});
    if (shift >= 0) begin
      scaled = value <<< shift;
      if ((scaled >>> shift) != value) begin
        scaled = value < 0 ? -limit - 1 : limit;
      end
    end else begin
      half = '0;
      half[-shift-1] = 1'b1;
      scaled = (value + half) >>> (-shift);
    end
    if (scaled > limit) begin
      return limit[MANT_W-1:0];
    end else if (scaled < -limit - 1) begin
      return {1'b1, {(MANT_W - 1) {1'b0}}};
    end
    return scaled[MANT_W-1:0];
  endfunction

  // value 2^shift for shift >= 0, saturated, equal to scale_saturate for every gram_t value
  function automatic mant_t shift_left_saturate(gram_t value, logic [LEFT_W-1:0] shift);
    logic [GRAM_W-1:0] same;
    logic fits;
    same[GRAM_W-1] = 1'b1;
    for (int k = GRAM_W - 2; k >= 0; k--) begin
      same[k] = same[k+1] && value[k] == value[GRAM_W-1];
    end
    if (int'(shift) <= MANT_W - 1) begin
      fits = same[MANT_W-1-int'(shift)];
    end else begin
      fits = value == '0;
    end
    if (fits) begin
      return MANT_W'(value <<< shift);
    end
    return value[GRAM_W-1] ? {1'b1, {(MANT_W - 1) {1'b0}}} : {1'b0, {(MANT_W - 1) {1'b1}}};
  endfunction

  // value 2^-shift for shift >= 1, rounded half up and saturated as scale_saturate does
  function automatic mant_t shift_right_saturate(gram_t value, logic [RIGHT_W-1:0] shift);
    gram_t quotient;
    logic  round;
    quotient = value >>> shift;
    round = value[int'(shift)-1];
    if (quotient >= gram_t'({1'b0, {(MANT_W - 1) {1'b1}}})) begin
      return {1'b0, {(MANT_W - 1) {1'b1}}};
    end else if (quotient < -gram_t'({1'b1, {(MANT_W - 1) {1'b0}}})) begin
      return {1'b1, {(MANT_W - 1) {1'b0}}};
    end
    return MANT_W'(quotient) + MANT_W'(round);
  endfunction

  function automatic mant_t normalize(gram_t value, logic signed [SHIFT_W-1:0] shift);
    if (shift >= 0) begin
      return shift_left_saturate(value, LEFT_W'(shift));
    end
    return shift_right_saturate(value, RIGHT_W'(-shift));
  endfunction

  // phase counter
  logic [2:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  // frame queue
  frame_t frame_in;
  frame_t frame_head;
  logic frame_push;
  logic frame_push_ready;
  logic frame_pop;
  logic frame_valid;
  logic [$clog2(FRAME_DEPTH+1)-1:0] frame_count;

  assign frame_in.frame_id = i_chan_frame.cfg.frame_id;
  assign frame_in.base = i_chan_frame.base;
  assign frame_in.num_sc = i_chan_frame.cfg.num_sc;
  assign frame_in.num_layers = i_chan_frame.cfg.num_layers;
  assign frame_push = i_chan_frame.valid && !i_chan_frame.lost && i_chan_frame.cfg.num_sc != '0;

  // the frame's pooled value is status only, sigma^2 comes with each entry
  logic unused_frame_noise;

  assign unused_frame_noise = ^i_chan_frame.noise_var;

  bnc_fifo #(
      .WIDTH  ($bits(frame_t)),
      .DEPTH  (FRAME_DEPTH),
      .USE_RAM(1'b0)
  ) u_frame_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(frame_push),
      .o_push_ready(frame_push_ready),
      .i_push_data (frame_in),
      .o_pop_valid (frame_valid),
      .i_pop_ready (frame_pop),
      .o_pop_data  (frame_head),
      .o_count     (frame_count)
  );

  // a-path read issue
  logic a_active_r;
  frame_t a_frame_r;
  sc_t a_sc_r;
  logic a_read_r;
  logic [A_PIPE-1:0] a_pipe_r;
  logic [$clog2(QR_DEPTH+1)-1:0] qr_count;
  logic [$clog2(PENDING_DEPTH+1)-1:0] pending_count;
  logic [1:0] a_in_flight;
  logic a_issue;
  a_meta_t a_meta_r;
  logic h_read_r;
  logic h_issue;
  pending_t pending_head;
  pending_t h_meta_r;
  logic unused_h_entry;
  ring_addr_t read_entry_r;

  assign a_in_flight = 2'(a_pipe_r[7:0] != '0) + 2'(a_pipe_r[A_PIPE-2:8] != '0);
  assign a_issue = phase_r == A_DECIDE && a_active_r
      && (32'(qr_count) + 32'(a_in_flight) < QR_DEPTH)
      && (32'(pending_count) + 32'(a_in_flight) < PENDING_DEPTH);
  assign frame_pop = frame_valid && !a_active_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      a_active_r <= 1'b0;
      a_sc_r <= '0;
      a_read_r <= 1'b0;
      h_read_r <= 1'b0;
      a_pipe_r <= '0;
    end else begin
      a_read_r <= a_issue;
      h_read_r <= h_issue;
      a_pipe_r <= {a_pipe_r[A_PIPE-2:0], a_read_r};
      if (frame_pop) begin
        a_active_r <= 1'b1;
        a_sc_r <= '0;
      end else if (a_issue) begin
        a_sc_r <= a_sc_r + 1'b1;
        if (a_sc_r == a_frame_r.num_sc - 1'b1) begin
          a_active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_pop) begin
      a_frame_r <= frame_head;
    end
    if (a_issue) begin
      a_meta_r.tag.frame_id <= a_frame_r.frame_id;
      a_meta_r.tag.sc <= a_sc_r;
      a_meta_r.tag.first <= a_sc_r == '0;
      a_meta_r.tag.last <= a_sc_r == a_frame_r.num_sc - 1'b1;
      a_meta_r.entry <= ring_add(a_frame_r.base, a_sc_r);
      a_meta_r.num_layers <= a_frame_r.num_layers;
      read_entry_r <= ring_add(a_frame_r.base, a_sc_r);
    end else if (h_issue) begin
      read_entry_r <= pending_head.entry;
    end
    if (h_issue) begin
      h_meta_r <= pending_head;
    end
  end

  assign unused_h_entry  = ^h_meta_r.entry;
  assign o_chan_rd_valid = a_read_r | h_read_r;
  assign o_chan_rd_entry = read_entry_r;

  // channel capture with unused layers zeroed, metadata kept for two periods
  chan_entry_t h_r;
  chan_entry_t h_copy_r;
  a_meta_t meta_capture_r;
  a_meta_t meta_n_r;
  logic [NOISE_VAR_W-1:0] noise_capture_r;
  logic [NOISE_VAR_W-1:0] noise_n_r;

  always_ff @(posedge i_clk) begin
    if (phase_r == A_CAPTURE) begin
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          h_r[ant][layer] <= layer < int'(a_meta_r.num_layers) ? i_chan_rd_data[ant][layer] : '0;
        end
      end
    end
    if (phase_r == A_CAPTURE) begin
      h_copy_r <= h_r;
      meta_capture_r <= a_meta_r;
      meta_n_r <= meta_capture_r;
    end
    // sigma^2 of the subcarrier's interval, read with its channel
    if (phase_r == A_CAPTURE) begin
      noise_capture_r <= i_chan_rd_noise_var;
      noise_n_r <= noise_capture_r;
    end
  end

  // five multiply-accumulate lanes, one antenna per step
  product_t product_re_a_r[LANES];
  product_t product_re_b_r[LANES];
  product_t product_im_a_r[LANES];
  product_t product_im_b_r[LANES];
  logic [2:0] step_r;

  // step counter
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      step_r <= 3'(-STEP_PHASE);
    end else begin
      step_r <= step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      chan_t x;
      chan_t y;
      x = h_r[step_r[1:0]][ROW_OF[lane+LANES*int'(step_r[2])]];
      y = h_r[step_r[1:0]][COLUMN_OF[lane+LANES*int'(step_r[2])]];
      product_re_a_r[lane] <= x.re * y.re;
      product_re_b_r[lane] <= x.im * y.im;
      product_im_a_r[lane] <= x.re * y.im;
      product_im_b_r[lane] <= x.im * y.re;
    end
  end

  // complex product terms
  term_t term_re_r[LANES];
  term_t term_im_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      term_re_r[lane] <= term_t'(product_re_a_r[lane]) + term_t'(product_re_b_r[lane]);
      term_im_r[lane] <= term_t'(product_im_a_r[lane]) - term_t'(product_im_b_r[lane]);
    end
  end

  // The partial sum restarts behind the adder, in the cycle that completes an entry, so the
  // clear and its fanout stay off the adder path.
  gram_t sum_re[LANES];
  gram_t sum_im[LANES];
  gram_t partial_re_r[LANES];
  gram_t partial_im_r[LANES];
  gram_t gram_re_r[ENTRIES];
  gram_t gram_im_r[ENTRIES];
  logic sum_complete;

  assign sum_complete = phase_r == FIRST_COMPLETE || phase_r == SECOND_COMPLETE;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_re[lane] = partial_re_r[lane] + gram_t'(term_re_r[lane]);
      sum_im[lane] = partial_im_r[lane] + gram_t'(term_im_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      partial_re_r[lane] <= sum_complete ? '0 : sum_re[lane];
      partial_im_r[lane] <= sum_complete ? '0 : sum_im[lane];
      if (phase_r == FIRST_COMPLETE) begin
        gram_re_r[lane] <= sum_re[lane];
        gram_im_r[lane] <= sum_im[lane];
      end
      if (phase_r == SECOND_COMPLETE) begin
        gram_re_r[LANES+lane] <= sum_re[lane];
        gram_im_r[LANES+lane] <= sum_im[lane];
      end
    end
  end

  // Largest diagonal element plus the noise. The diagonal is complete three cycles before the
  // total is taken, so the maximum runs free over two register stages.
  localparam logic [2:0] N1 = 3'd4;

  logic [TOTAL_W-1:0] total_r;
  logic [DIAG_RAW_W-1:0] pair_max_r[2];
  logic [DIAG_RAW_W-1:0] diag_max_r;

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      logic [DIAG_RAW_W-1:0] even;
      logic [DIAG_RAW_W-1:0] odd;
      even = DIAG_RAW_W'(gram_re_r[2*pair]);
      odd  = DIAG_RAW_W'(gram_re_r[2*pair+1]);
      pair_max_r[pair] <= odd > even ? odd : even;
    end
    diag_max_r <= pair_max_r[1] > pair_max_r[0] ? pair_max_r[1] : pair_max_r[0];
    if (phase_r == N1) begin
      total_r <= (TOTAL_W'(diag_max_r) << NOISE_VAR_FRAC) + TOTAL_W'(noise_n_r);
    end
  end

  // scale exponent m = floor((p - 7) / 2)
  logic [POSITION_W-1:0] leading_zeros;
  logic total_zero;
  logic signed [EXP_W-1:0] exponent_r;
  logic signed [SHIFT_W-1:0] a_shift_r;
  logic [LEFT_W-1:0] h_shift_r;

  bnc_lzc #(
      .WIDTH(TOTAL_W)
  ) u_lzc (
      .i_value   (total_r),
      .o_count   (leading_zeros),
      .o_all_zero(total_zero)
  );

  always_ff @(posedge i_clk) begin
    if (phase_r == N1 + 3'd1) begin
      int exponent;
      if (total_zero || leading_zeros >= POSITION_W'(TOTAL_W - 1)) begin
        exponent = EXP_MIN;
      end else begin
        exponent = (TOTAL_W - 1 - int'(leading_zeros) - 7) >>> 1;
      end
      exponent_r <= EXP_W'(exponent);
      a_shift_r  <= SHIFT_W'(MANT_FRAC - 2 * exponent);
      h_shift_r  <= LEFT_W'(MANT_FRAC - exponent);
    end
  end

  // normalized a and sigma^2
  logic [MANT_W-1:0] diag_n_r[NUM_LAYERS];
  cplx_t offdiag_n_r[OFFDIAG];
  logic [MANT_W-1:0] sigma_n_r;

  always_ff @(posedge i_clk) begin
    if (phase_r == N1 + 3'd2) begin
      int shift_a;
      mant_t sigma;
      shift_a = MANT_FRAC - 2 * int'(exponent_r);
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        diag_n_r[layer] <= normalize(gram_re_r[layer], a_shift_r);
      end
      for (int k = 0; k < OFFDIAG; k++) begin
        offdiag_n_r[k].re <= normalize(gram_re_r[NUM_LAYERS+k], a_shift_r);
        offdiag_n_r[k].im <= normalize(gram_im_r[NUM_LAYERS+k], a_shift_r);
      end
      sigma = scale_saturate(wide_t'({1'b0, noise_n_r}), shift_a - NOISE_VAR_FRAC);
      sigma_n_r <= MANT_W'(sigma) < MANT_W'(i_noise_floor) ? MANT_W'(i_noise_floor) : sigma;
    end
  end

  // qr input with sigma^2 on the diagonal and h^h
  qr_in_t   qr_out_r;
  pending_t pending_out_r;

  always_ff @(posedge i_clk) begin
    if (phase_r == N1 + 3'd3) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        logic [MANT_W:0] sum;
        sum = {1'b0, diag_n_r[layer]} + {1'b0, sigma_n_r};
        if (sum[MANT_W:MANT_W-1] != '0) begin
          qr_out_r.diag[layer] <= {1'b0, {(MANT_W - 1) {1'b1}}};
        end else begin
          qr_out_r.diag[layer] <= sum[MANT_W-1:0];
        end
        for (int ant = 0; ant < NUM_ANT; ant++) begin
          cplx_t value;
          value.re = shift_left_saturate(gram_t'(h_copy_r[ant][layer].re), h_shift_r);
          value.im = shift_left_saturate(gram_t'(h_copy_r[ant][layer].im), h_shift_r);
          qr_out_r.hh[layer][ant] <= conjugate(value);
        end
      end
      qr_out_r.offdiag <= {
        offdiag_n_r[5],
        offdiag_n_r[4],
        offdiag_n_r[3],
        offdiag_n_r[2],
        offdiag_n_r[1],
        offdiag_n_r[0]
      };
      qr_out_r.tag <= meta_n_r.tag;
      qr_out_r.exponent <= exponent_r;
      pending_out_r.tag <= meta_n_r.tag;
      pending_out_r.entry <= meta_n_r.entry;
      pending_out_r.num_layers <= meta_n_r.num_layers;
      pending_out_r.exponent <= exponent_r;
      pending_out_r.noise_var <= sigma_n_r;
    end
  end

  // qr input buffer and the queue of h passes still to be read
  logic a_push;
  logic qr_push_ready;
  logic pending_push_ready;
  logic pending_valid;
  logic [$clog2(H_DEPTH+1)-1:0] h_count;
  logic [1:0] h_in_flight;
  logic qr_fifo_valid;
  logic qr_fifo_ready;
  qr_in_t qr_fifo_data;

  assign a_push = a_pipe_r[A_PIPE-1];

  bnc_fifo #(
      .WIDTH  ($bits(qr_in_t)),
      .DEPTH  (QR_DEPTH),
      .USE_RAM(1'b0)
  ) u_qr_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(a_push),
      .o_push_ready(qr_push_ready),
      .i_push_data (qr_out_r),
      .o_pop_valid (qr_fifo_valid),
      .i_pop_ready (qr_fifo_ready),
      .o_pop_data  (qr_fifo_data),
      .o_count     (qr_count)
  );

  // output register, so that the FIFO's read select stays inside the unit
  logic qr_skid_valid;
  logic port_qr_valid_r;

  bnc_skid #(
      .WIDTH($bits(qr_in_t))
  ) u_qr_skid (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(qr_fifo_valid),
      .o_ready(qr_fifo_ready),
      .i_data (qr_fifo_data),
      .o_valid(qr_skid_valid),
      .i_ready(i_qr_ready),
      .o_data (o_qr_data)
  );

  // The port valid is a copy of the skid's output valid, formed from its
  // handshakes, so that port_rst_n gates only the ports. The skid's own gate
  // would load port_rst_n with its ready and reset logic.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      port_qr_valid_r <= 1'b0;
    end else begin
      port_qr_valid_r <= (qr_skid_valid && !i_qr_ready) || !qr_fifo_ready || qr_fifo_valid;
    end
  end

  assign o_qr_valid = port_rst_n & port_qr_valid_r;

  bnc_fifo #(
      .WIDTH  ($bits(pending_t)),
      .DEPTH  (PENDING_DEPTH),
      .USE_RAM(1'b1)
  ) u_pending_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(a_push),
      .o_push_ready(pending_push_ready),
      .i_push_data (pending_out_r),
      .o_pop_valid (pending_valid),
      .i_pop_ready (h_issue),
      .o_pop_data  (pending_head),
      .o_count     (pending_count)
  );

  // h-path, second read of the entry. H is read again rather than buffered
  // across the qr latency, which would hold about sixty entries.
  logic [3:0] h_pipe_r;
  h_pass_t h_out_r;
  chan_entry_t h_raw_r;
  logic release_r;
  logic [LEFT_W-1:0] pass_shift_r;

  assign h_in_flight = 2'(h_pipe_r != '0);
  assign h_issue = phase_r == H_DECIDE && pending_valid
      && (32'(h_count) + 32'(h_in_flight) < H_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      h_pipe_r  <= '0;
      release_r <= 1'b0;
    end else begin
      h_pipe_r  <= {h_pipe_r[2:0], h_read_r};
      release_r <= h_pipe_r[1] && h_meta_r.tag.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r == H_CAPTURE) begin
      h_raw_r <= i_chan_rd_data;
      pass_shift_r <= LEFT_W'(MANT_FRAC - int'(h_meta_r.exponent));
    end
    if (phase_r == H_CAPTURE + 3'd1) begin
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          if (layer < int'(h_meta_r.num_layers)) begin
            h_out_r.h[ant][layer].re <= shift_left_saturate(
                gram_t'(h_raw_r[ant][layer].re), pass_shift_r
            );
            h_out_r.h[ant][layer].im <= shift_left_saturate(
                gram_t'(h_raw_r[ant][layer].im), pass_shift_r
            );
          end else begin
            h_out_r.h[ant][layer] <= '0;
          end
        end
      end
      h_out_r.tag <= h_meta_r.tag;
      h_out_r.exponent <= h_meta_r.exponent;
      h_out_r.noise_var <= h_meta_r.noise_var;
    end
  end

  assign o_chan_release = release_r;

  // Output buffer of two entries that shift toward the head, so o_h_data
  // comes straight from a register. port_h_valid_r drives only the port gate.
  localparam logic [$clog2(H_DEPTH+1)-1:0] H_FULL = ($clog2(H_DEPTH + 1))'(H_DEPTH);

  logic h_push;
  logic h_pop;
  logic [$clog2(H_DEPTH+1)-1:0] h_count_nxt;
  logic port_h_valid_r;
  h_pass_t h_head_r;
  h_pass_t h_tail_r;
  logic h_head_load;
  logic h_tail_load;

  assign h_push = h_pipe_r[3] && h_count != H_FULL;
  assign h_pop  = (h_count != '0) & i_h_ready & rst_n;

  always_comb begin
    h_count_nxt = h_count;
    if (h_push && !h_pop) begin
      h_count_nxt = h_count + 1'b1;
    end else if (h_pop && !h_push) begin
      h_count_nxt = h_count - 1'b1;
    end
  end

  assign h_head_load = h_count == H_FULL ? h_pop : h_push && (h_count == '0 || h_pop);
  assign h_tail_load = h_push && h_count_nxt == H_FULL;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      h_count <= '0;
      port_h_valid_r <= 1'b0;
    end else begin
      h_count <= h_count_nxt;
      port_h_valid_r <= h_count_nxt != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (h_head_load) begin
      h_head_r <= h_count == H_FULL ? h_tail_r : h_out_r;
    end
    if (h_tail_load) begin
      h_tail_r <= h_out_r;
    end
  end

  assign o_h_valid = port_rst_n & port_h_valid_r;
  assign o_h_data  = h_head_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n) !frame_push || frame_push_ready);
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(frame_count) <= FRAME_DEPTH);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !a_push || (qr_push_ready && pending_push_ready));
  assert property (@(posedge i_clk) disable iff (!rst_n) !h_pipe_r[3] || h_count != H_FULL);
  assert property (@(posedge i_clk) disable iff (!rst_n) h_count <= H_FULL);
  assert property (@(posedge i_clk) disable iff (!rst_n) port_h_valid_r == (h_count != '0));
  assert property (@(posedge i_clk) disable iff (!rst_n) port_qr_valid_r == qr_skid_valid);

  logic h_stalled_r;
  h_pass_t h_data_last_r;

  always_ff @(posedge i_clk) begin
    h_stalled_r <= o_h_valid & ~i_h_ready;
    h_data_last_r <= o_h_data;
  end

  assert property (@(posedge i_clk) disable iff (!rst_n) !h_stalled_r || o_h_valid);
  assert property (@(posedge i_clk) disable iff (!rst_n) !h_stalled_r || o_h_data == h_data_last_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) !(a_read_r && h_read_r));
  assert property (@(posedge i_clk) disable iff (!rst_n) !a_read_r || (phase_r == 3'd0));
  assert property (@(posedge i_clk) disable iff (!rst_n) !h_read_r || (phase_r == 3'd4));
  assert property (@(posedge i_clk) disable iff (!rst_n) step_r == phase_r - 3'(STEP_PHASE));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(i_chan_frame.valid && !i_chan_frame.lost) || (i_chan_frame.cfg.num_sc != '0));

endmodule
