module bnc_chest_bridge
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_prep_start,
    input  logic                     i_prep_set,
    input  logic    [INTERVAL_W-1:0] i_prep_slot,
    input  sc_t                      i_prep_length,
    input  logic    [    LOG2_W-1:0] i_prep_log2_size,
    output logic                     o_prep_busy,
    output logic                     o_prep_done,
    output logic                     o_end_read,
    output logic    [END_ADDR_W-1:0] o_end_addr,
    input  tap_iq_t                  i_end_data,
    input  logic                     i_valid,
    input  logic                     i_start,
    input  logic                     i_bridge,
    input  logic                     i_set,
    input  logic    [           1:0] i_class,
    output tap_iq_t                  o_fill
);

  localparam int READ_LATENCY = 2;
  localparam int ENDS = 6;
  localparam int CLASS_READS = 2 * ENDS;
  localparam int SUM_W = TAP_W + 6;
  localparam int SQUARE_W = 2 * STEPS_W;
  localparam int DIVIDE_STEPS = FRACTION_W;
  localparam int FILL_PART_W = 24;
  localparam int FILL_W = COEF_W + 20;
  localparam logic signed [FILL_W-1:0] FILL_MAX = FILL_W'((1 << (TAP_W - 1)) - 1);
  localparam logic signed [FILL_W-1:0] FILL_MIN = -FILL_W'(1 << (TAP_W - 1));

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [FILL_W-1:0] fill_t;

  typedef struct packed {
    sum_t value;
    sum_t slope;
    sum_t curve;
  } ends_t;

  // coefficient sets: [set][class][component][power]
  coef_t coef_r[2][4][2][6];
  logic [FRACTION_W-1:0] recip_r[2][4];

  // preparation
  logic busy_r;
  logic set_r;
  logic [INTERVAL_W-1:0] slot_r;
  logic [STEPS_W-1:0] steps_r[4];
  logic [SQUARE_W-1:0] square_r[4];
  sc_t last_r[4];
  logic reading_r;
  logic [1:0] read_class_r;
  logic [3:0] read_index_r;
  sc_t offset;
  logic [READ_LATENCY-1:0] back_valid_r;
  logic [READ_LATENCY-1:0][1:0] back_class_r;
  logic [READ_LATENCY-1:0][3:0] back_index_r;
  logic [2:0] position;
  sum_t term_value[2];
  sum_t term_slope[2];
  sum_t term_curve[2];
  ends_t running_r[2];
  ends_t ends0_r[2];
  logic compute_r;
  logic [1:0] compute_class_r;
  coef_t v0_r[2];
  coef_t v1_r[2];
  coef_t a0_r[2];
  coef_t a1_r[2];
  coef_t delta_r[2];
  coef_t p0_r[2];
  logic write_r;
  logic [1:0] write_class_r;
  logic finish_r;

  // reciprocals 2^20 / S by restoring division
  logic dividing_r;
  logic [4:0] divide_count_r;
  logic [STEPS_W:0] remainder_r[4];

  // evaluation
  logic block_set_r;
  logic [FRACTION_W-1:0] t_r[4];
  logic [FRACTION_W-1:0] t_next;
  logic e1_valid_r;
  logic [2:0] e1_tag_r;
  logic [FRACTION_W-1:0] e1_t_r;
  logic [5:0] step_valid;
  logic [5:0][2:0] step_tag;
  logic [5:0][FRACTION_W-1:0] step_t;
  coef_t step_a[2][6];
  fill_t fill_high_r[2];
  fill_t fill_low_r[2];
  tap_iq_t fill_r;

  function automatic tap_t fill_round(input fill_t high, input fill_t low);
    fill_t value;
    value = ((high <<< FILL_PART_W) + low + (fill_t'(1) <<< (RECIPROCAL_56_SHIFT - 1))) >>> RECIPROCAL_56_SHIFT;
    if (value > FILL_MAX) return TAP_W'(FILL_MAX);
    if (value < FILL_MIN) return TAP_W'(FILL_MIN);
    return TAP_W'(value);
  endfunction

  // class c runs from its last position e = L - 1 - ((L - 1 - c) mod 4) to c + P in S steps of 4
  always_ff @(posedge i_clk) begin
    if (i_prep_start) begin
      set_r  <= i_prep_set;
      slot_r <= i_prep_slot;
      for (int c = 0; c < 4; c++) begin
        steps_r[c] <= STEPS_W'((12'd1 << (i_prep_log2_size - LOG2_W'(2))) - 12'((i_prep_length - 1'b1 - SC_W'(c)) >> 2));
        last_r[c] <= i_prep_length - 1'b1 - SC_W'(2'((i_prep_length - 1'b1 - SC_W'(c))));
      end
    end
    for (int c = 0; c < 4; c++) begin
      square_r[c] <= SQUARE_W'(steps_r[c]) * SQUARE_W'(steps_r[c]);
    end
  end

  // 48 reads, for each class y0 to y5 from its end backwards, then z0 to z5 from its start
  assign offset = (read_index_r < 4'(ENDS)) ? last_r[read_class_r] - SC_W'({read_index_r, 2'b00}) :
      SC_W'(read_class_r) + SC_W'({read_index_r - 4'(ENDS), 2'b00});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      reading_r <= 1'b0;
      read_class_r <= '0;
      read_index_r <= '0;
    end else begin
      if (i_prep_start) begin
        busy_r <= 1'b1;
        reading_r <= 1'b1;
        read_class_r <= '0;
        read_index_r <= '0;
      end else if (reading_r) begin
        read_index_r <= read_index_r + 1'b1;
        if (read_index_r == 4'(CLASS_READS - 1)) begin
          read_index_r <= '0;
          read_class_r <= read_class_r + 1'b1;
          reading_r <= read_class_r != 2'd3;
        end
      end
      if (finish_r) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_end_read = reading_r;
  assign o_end_addr = END_ADDR_W'(slot_r * END_SLOT) + ((offset < SC_W'(END_HEAD)) ? END_ADDR_W'(offset) :
      END_ADDR_W'(END_HEAD) + END_ADDR_W'(offset[4:0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_valid_r <= '0;
    end else begin
      back_valid_r <= {back_valid_r[READ_LATENCY-2:0], reading_r};
    end
  end

  always_ff @(posedge i_clk) begin
    back_class_r <= {back_class_r[READ_LATENCY-2:0], read_class_r};
    back_index_r <= {back_index_r[READ_LATENCY-2:0], read_index_r};
  end

  // value, 3-point slope and 6-point curvature sums of each end
  assign position = (back_index_r[READ_LATENCY-1] < 4'(ENDS)) ? 3'(back_index_r[READ_LATENCY-1]) :
      3'(back_index_r[READ_LATENCY-1] - 4'(ENDS));

  always_comb begin
    for (int component = 0; component < 2; component++) begin
      sum_t value;
      value = (component == 0) ? sum_t'(i_end_data.re) : sum_t'(i_end_data.im);
      term_value[component] = (position == 3'd0) ? value : '0;
      case (position)
        3'd0: term_slope[component] = 3 * value;
        3'd1: term_slope[component] = -4 * value;
        3'd2: term_slope[component] = value;
        default: term_slope[component] = '0;
      endcase
      case (position)
        3'd0, 3'd5: term_curve[component] = 5 * value;
        3'd1, 3'd4: term_curve[component] = -value;
        default: term_curve[component] = -4 * value;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compute_r <= 1'b0;
    end else begin
      compute_r <= back_valid_r[READ_LATENCY-1] && back_index_r[READ_LATENCY-1] == 4'(CLASS_READS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (back_valid_r[READ_LATENCY-1]) begin
      for (int component = 0; component < 2; component++) begin
        if (position == 3'd0) begin
          running_r[component] <= '{
              term_value[component],
              term_slope[component],
              term_curve[component]
          };
        end else begin
          running_r[component].slope <= running_r[component].slope + term_slope[component];
          running_r[component].curve <= running_r[component].curve + term_curve[component];
        end
        if (back_index_r[READ_LATENCY-1] == 4'(ENDS - 1)) begin
          ends0_r[component] <= '{
              running_r[component].value,
              running_r[component].slope + term_slope[component],
              running_r[component].curve + term_curve[component]
          };
        end
      end
    end
    compute_class_r <= back_class_r[READ_LATENCY-1];
  end

  // scaled terms: running_r holds the start of the class, ends0_r its end
  always_ff @(posedge i_clk) begin
    if (compute_r) begin
      for (int component = 0; component < 2; component++) begin
        v0_r[component] <= coef_t'(ends0_r[component].slope) * coef_t'(steps_r[compute_class_r]);
        v1_r[component] <= -(coef_t'(running_r[component].slope) * coef_t'(steps_r[compute_class_r]));
        a0_r[component] <= coef_t'(ends0_r[component].curve) * coef_t'(square_r[compute_class_r]);
        a1_r[component] <= coef_t'(running_r[component].curve) * coef_t'(square_r[compute_class_r]);
        delta_r[component] <= coef_t'(running_r[component].value) - coef_t'(ends0_r[component].value);
        p0_r[component] <= coef_t'(ends0_r[component].value);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r  <= 1'b0;
      finish_r <= 1'b0;
    end else begin
      write_r  <= compute_r;
      finish_r <= write_r && write_class_r == 2'd3;
    end
  end

  always_ff @(posedge i_clk) begin
    write_class_r <= compute_class_r;
    if (write_r) begin
      for (int component = 0; component < 2; component++) begin
        coef_r[set_r][write_class_r][component][0] <= 56 * p0_r[component];
        coef_r[set_r][write_class_r][component][1] <= 28 * v0_r[component];
        coef_r[set_r][write_class_r][component][2] <= a0_r[component];
        coef_r[set_r][write_class_r][component][3] <= 560 * delta_r[component] - 168 * v0_r[component] -
            112 * v1_r[component] - 3 * a0_r[component] + a1_r[component];
        coef_r[set_r][write_class_r][component][4] <= -840 * delta_r[component] + 224 * v0_r[component] +
            196 * v1_r[component] + 3 * a0_r[component] - 2 * a1_r[component];
        coef_r[set_r][write_class_r][component][5] <= 336 * delta_r[component] -
            84 * (v0_r[component] + v1_r[component]) - a0_r[component] + a1_r[component];
      end
    end
  end

  assign o_prep_busy = busy_r;
  assign o_prep_done = finish_r;

  // step fractions R = floor(2^20 / S)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dividing_r <= 1'b0;
      divide_count_r <= '0;
    end else if (i_prep_start) begin
      dividing_r <= 1'b1;
      divide_count_r <= '0;
    end else if (dividing_r) begin
      divide_count_r <= divide_count_r + 1'b1;
      dividing_r <= divide_count_r != 5'(DIVIDE_STEPS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (dividing_r) begin
      for (int c = 0; c < 4; c++) begin
        logic [STEPS_W+1:0] shifted;
        if (divide_count_r == '0) begin
          remainder_r[c] <= '0;
          recip_r[set_r][c] <= '0;
        end else begin
          shifted = {remainder_r[c], divide_count_r == 5'd1};
          if (shifted >= (STEPS_W + 2)'(steps_r[c])) begin
            remainder_r[c] <= (STEPS_W + 1)'(shifted - (STEPS_W + 2)'(steps_r[c]));
            recip_r[set_r][c] <= {recip_r[set_r][c][FRACTION_W-2:0], 1'b1};
          end else begin
            remainder_r[c] <= (STEPS_W + 1)'(shifted);
            recip_r[set_r][c] <= {recip_r[set_r][c][FRACTION_W-2:0], 1'b0};
          end
        end
      end
    end
  end

  // evaluation: t = j R per class, then Horner from b5 down to b0
  // The step fractions are read with the set registered at the block's start, because i_set is
  // decided late in the start cycle. A block's bridge samples begin a cycle after its start.
  assign t_next = t_r[i_class] + recip_r[block_set_r][i_class];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < 4; c++) begin
        t_r[c] <= '0;
      end
      e1_valid_r  <= 1'b0;
      block_set_r <= 1'b0;
    end else begin
      e1_valid_r <= i_valid;
      if (i_valid && i_start) begin
        for (int c = 0; c < 4; c++) begin
          t_r[c] <= '0;
        end
        block_set_r <= i_set;
      end else if (i_valid && i_bridge) begin
        t_r[i_class] <= t_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    e1_tag_r <= {i_set, i_class};
    e1_t_r   <= t_next;
  end

  assign step_valid[0] = e1_valid_r;
  assign step_tag[0] = e1_tag_r;
  assign step_t[0] = e1_t_r;
  assign step_a[0][0] = coef_r[e1_tag_r[2]][e1_tag_r[1:0]][0][5];
  assign step_a[1][0] = coef_r[e1_tag_r[2]][e1_tag_r[1:0]][1][5];

  for (genvar step = 0; step < 5; step++) begin : g_step
    for (genvar component = 0; component < 2; component++) begin : g_component
      logic valid;
      logic [2:0] tag;
      logic [FRACTION_W-1:0] t;

      bnc_chest_horner #(
          .TAG_W(3)
      ) u_horner (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(step_valid[step]),
          .i_tag  (step_tag[step]),
          .i_a    (step_a[component][step]),
          .i_t    (step_t[step]),
          .i_b    (coef_r[step_tag[step][2]][step_tag[step][1:0]][component][4-step]),
          .o_valid(valid),
          .o_tag  (tag),
          .o_t    (t),
          .o_a    (step_a[component][step+1])
      );

      if (component == 0) begin : g_control
        assign step_valid[step+1] = valid;
        assign step_tag[step+1] = tag;
        assign step_t[step+1] = t;
      end else begin : g_step_check
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            valid == step_valid[step+1] && (!valid || tag == step_tag[step+1] && t == step_t[step+1]));
      end
    end
  end

  // fill = (a 299593 + 2^23) >> 24, as two partial products
  always_ff @(posedge i_clk) begin
    for (int component = 0; component < 2; component++) begin
      fill_high_r[component] <= fill_t'($signed(
          step_a[component][5][COEF_W-1:FILL_PART_W]
      )) * fill_t'(RECIPROCAL_56);
      fill_low_r[component] <= fill_t'($signed(
          {1'b0, step_a[component][5][FILL_PART_W-1:0]}
      )) * fill_t'(RECIPROCAL_56);
    end
    fill_r.re <= fill_round(fill_high_r[0], fill_low_r[0]);
    fill_r.im <= fill_round(fill_high_r[1], fill_low_r[1]);
  end

  assign o_fill = fill_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prep_start |-> !busy_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish_r |-> !dividing_r);

  // a set is rewritten only once every value that uses it has left the Horner steps
  for (genvar step = 0; step < 6; step++) begin : g_set_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_r && step_valid[step] |-> step_tag[step][2] != set_r);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_bridge |-> !(dividing_r && i_set == set_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_bridge |-> i_set == block_set_r);

endmodule
