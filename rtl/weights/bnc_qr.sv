module bnc_qr
  import bnc_pkg::*;
  import bnc_weights_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    output logic o_ready,
    input qr_in_t i_data,
    output logic o_valid,
    input logic i_ready,
    output qr_out_t o_data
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

  typedef logic [QR_SLOT_W-1:0] qr_slot_t;
  typedef logic [$clog2(QR_PERIOD)-1:0] phase_t;
  typedef logic signed [MANT_W-1:0] mant_t;
  typedef logic signed [MANT_W:0] pair_sum_t;

  localparam int ROWS = NUM_LAYERS;
  localparam int ROW_W = $bits(qr_row_t);
  localparam int OUT_DEPTH = 2;
  localparam int SUB_TAG_W = 5;
  localparam int UNITS_A = NUM_LAYERS - 1;

  // schedule, in ticks from acceptance
  localparam int SUB_TICK[QR_ROTATIONS] = '{QR_S1, QR_S2, QR_S3, QR_S4, QR_S5, QR_S6};
  localparam int P_ROW[QR_ROTATIONS] = '{0, 0, 0, 1, 1, 2};
  localparam int Q_ROW[QR_ROTATIONS] = '{1, 2, 3, 2, 3, 3};
  localparam int OUT_TICK = QR_WRITE6;

  // a pivot magnitude reaches the rotated rows this many ticks after it leaves the sub-unit
  localparam int DIAG_DELAY = QR_LCS + QR_LMUL - QR_LMAG;

  function automatic int mul_tick(logic [2:0] rotation);
    return SUB_TICK[rotation] + QR_LCS;
  endfunction

  function automatic int write_tick(logic [2:0] rotation);
    return SUB_TICK[rotation] + QR_LCS + QR_LMUL + 1;
  endfunction

  function automatic int magnitude_tick(logic [2:0] rotation);
    return SUB_TICK[rotation] + QR_LMAG + 1;
  endfunction

  // rows read at a rotation's sub-unit load, -1 for none
  function automatic int sub_pivot_row(logic [2:0] rotation);
    case (rotation)
      3'd3: return 1;
      3'd5: return 2;
      default: return -1;
    endcase
  endfunction

  function automatic int sub_element_row(logic [2:0] rotation);
    return rotation == 3'd0 ? -1 : Q_ROW[rotation];
  endfunction

  function automatic bit reads_row(logic [2:0] rotation, int row);
    return P_ROW[rotation] == row || Q_ROW[rotation] == row;
  endfunction

  // rows 3 and 4 leave the last rotation straight for the output
  function automatic bit writes_row(logic [2:0] rotation, int row);
    return rotation != 3'(QR_ROTATIONS - 1) && reads_row(rotation, row);
  endfunction

  function automatic bit schedule_ok();
    bit [QR_PERIOD-1:0] used;
    used = '0;
    for (int k = 0; k < QR_ROTATIONS; k++) begin
      if (used[SUB_TICK[k]%QR_PERIOD]) return 1'b0;
      used[SUB_TICK[k]%QR_PERIOD] = 1'b1;
    end
    for (int row = 0; row < ROWS; row++) begin
      bit [QR_PERIOD-1:0] reads;
      bit [QR_PERIOD-1:0] writes;
      reads = '0;
      writes = '0;
      writes[QR_ENTRY_WRITE%QR_PERIOD] = 1'b1;
      for (int k = 0; k < QR_ROTATIONS; k++) begin
        if (reads_row(3'(k), row)) begin
          if (reads[(mul_tick(3'(k))-1)%QR_PERIOD]) return 1'b0;
          reads[(mul_tick(3'(k))-1)%QR_PERIOD] = 1'b1;
        end
        if (sub_pivot_row(3'(k)) == row || sub_element_row(3'(k)) == row) begin
          if (reads[(SUB_TICK[k]-1)%QR_PERIOD]) return 1'b0;
          reads[(SUB_TICK[k]-1)%QR_PERIOD] = 1'b1;
        end
        if (writes_row(3'(k), row)) begin
          if (writes[write_tick(3'(k))%QR_PERIOD]) return 1'b0;
          writes[write_tick(3'(k))%QR_PERIOD] = 1'b1;
        end
      end
      if (row < 2) begin
        if (reads[(OUT_TICK-1)%QR_PERIOD]) return 1'b0;
      end
    end
    if (OUT_TICK >= QR_SLOTS * QR_PERIOD) return 1'b0;
    return 1'b1;
  endfunction

  function automatic qr_slot_t slot_back(qr_slot_t slot, int tick);
    return slot - qr_slot_t'(tick / QR_PERIOD);
  endfunction

  function automatic cplx_t real_to_cplx(logic [MANT_W-1:0] value);
    cplx_t result;
    result.re = value[MANT_W-1] ? {1'b0, {(MANT_W - 1) {1'b1}}} : value;
    result.im = '0;
    return result;
  endfunction

  function automatic logic [MANT_W-1:0] magnitude_of(mant_t value);
    return MANT_W'(value);
  endfunction

  function automatic pair_sum_t pair_sum(cplx_t value);
    return pair_sum_t'(value.re) + pair_sum_t'(value.im);
  endfunction

  function automatic bit imag_out_of_bound(mant_t value);
    return value > mant_t'(PIVOT_IM_BOUND) || value < -mant_t'(PIVOT_IM_BOUND);
  endfunction

  // tick counter
  logic advance_r;
  logic advance_nxt;
  phase_t phase_r;
  phase_t phase_nxt;
  qr_slot_t slot_r;
  logic port_ready_r;
  logic accept;

  assign phase_nxt = advance_r ? phase_r + 1'b1 : phase_r;

  // The port ready is registered from the next phase and advance, and drives
  // nothing inside, so that port_rst_n has only the port gates as loads.
  assign o_ready = port_rst_n & port_ready_r;
  assign accept  = i_valid & advance_r & (phase_r == '0) & rst_n;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      advance_r <= 1'b0;
      phase_r <= '0;
      slot_r <= '0;
      port_ready_r <= 1'b0;
    end else begin
      advance_r <= advance_nxt;
      phase_r <= phase_nxt;
      port_ready_r <= advance_nxt && phase_nxt == '0;
      if (advance_r && phase_r == phase_t'(QR_PERIOD - 1)) begin
        slot_r <= slot_r + 1'b1;
      end
    end
  end

  // per-slot state
  logic [QR_SLOTS-1:0] slot_valid_r;
  logic [QR_SLOTS-1:0] pivot_error_r;
  qr_in_t in_r;
  logic unused_in_tag;
  weight_tag_t tag_file[QR_SLOTS];
  logic signed [EXP_W-1:0] exponent_file[QR_SLOTS];

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_r <= i_data;
      tag_file[slot_r] <= i_data.tag;
      exponent_file[slot_r] <= i_data.exponent;
    end
  end


  // row memories
  logic [ROWS-1:0] row_read;
  qr_slot_t row_read_addr[ROWS];
  logic [ROWS-1:0] row_write;
  qr_slot_t row_write_addr[ROWS];
  qr_row_t row_write_data[ROWS];
  qr_row_t row_read_data[ROWS];
  qr_row_t entry_row[ROWS];

  for (genvar row = 0; row < ROWS; row++) begin : g_row_ram
    bnc_ram_1r1w #(
        .DEPTH  (QR_SLOTS),
        .WIDTH  (ROW_W),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (row_write[row]),
        .i_waddr(row_write_addr[row]),
        .i_wdata(row_write_data[row]),
        .i_re   (row_read[row]),
        .i_raddr(row_read_addr[row]),
        .o_rdata(row_read_data[row])
    );
  end

  // rows as they enter, lower triangle from the upper one
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      entry_row[row].b = in_r.hh[row];
      for (int column = 0; column < NUM_LAYERS; column++) begin
        if (column == row) begin
          entry_row[row].a[column] = real_to_cplx(in_r.diag[row]);
        end else if (column > row) begin
          entry_row[row].a[column] = in_r.offdiag[offdiag_index(2'(row), 2'(column))];
        end else begin
          entry_row[row].a[column] = conjugate(in_r.offdiag[offdiag_index(2'(column), 2'(row))]);
        end
      end
    end
  end

  // rotation sub-unit input
  mant_t sub_pivot;
  cplx_t sub_element;
  logic sub_load;
  logic [2:0] sub_rotation;
  qr_slot_t sub_slot;
  mant_t pivot_check;
  logic pivot_check_en;
  mant_t sub_pivot_r;
  cplx_t sub_element_r;
  logic [SUB_TAG_W-1:0] sub_tag_r;
  mant_t magnitude;
  logic [SUB_TAG_W-1:0] magnitude_tag;
  mant_t [DIAG_DELAY-1:0] magnitude_history_r;

  function automatic mant_t magnitude_delayed(int delay);
    return delay == 0 ? magnitude : magnitude_history_r[delay-1];
  endfunction

  always_comb begin
    sub_load = 1'b0;
    sub_rotation = '0;
    sub_slot = slot_r;
    sub_pivot = '0;
    sub_element = '0;
    pivot_check = '0;
    pivot_check_en = 1'b0;
    for (int k = 0; k < QR_ROTATIONS; k++) begin
      if (phase_r == phase_t'(SUB_TICK[k] % QR_PERIOD)) begin
        sub_load = 1'b1;
        sub_rotation = 3'(k);
        sub_slot = slot_back(slot_r, SUB_TICK[k]);
      end
    end
    case (sub_rotation)
      3'd0: begin
        sub_pivot   = entry_row[0].a[0].re;
        sub_element = entry_row[1].a[0];
      end
      3'd1: begin
        sub_pivot   = magnitude_delayed(QR_PIVOT_DELAY2);
        sub_element = row_read_data[2].a[0];
      end
      3'd2: begin
        sub_pivot   = magnitude_delayed(QR_PIVOT_DELAY3);
        sub_element = row_read_data[3].a[0];
      end
      3'd3: begin
        sub_pivot = row_read_data[1].a[1].re;
        sub_element = row_read_data[2].a[1];
        pivot_check = row_read_data[1].a[1].im;
        pivot_check_en = sub_load;
      end
      3'd4: begin
        sub_pivot   = magnitude_delayed(QR_PIVOT_DELAY5);
        sub_element = row_read_data[3].a[1];
      end
      default: begin
        sub_pivot = row_read_data[2].a[2].re;
        sub_element = row_read_data[3].a[2];
        pivot_check = row_read_data[2].a[2].im;
        pivot_check_en = sub_load;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      sub_pivot_r <= sub_pivot;
      sub_element_r <= sub_element;
      sub_tag_r <= {sub_element == '0, sub_rotation, sub_load & slot_valid_r[sub_slot]};
      magnitude_history_r <= {magnitude_history_r[DIAG_DELAY-2:0], magnitude};
    end
  end

  logic signed [COEF_W-1:0] rotation_c;
  coef_t rotation_s;
  logic signed [COEF_W:0] rotation_s_diff;
  logic signed [COEF_W:0] rotation_s_sum;
  logic [SUB_TAG_W-1:0] rotation_tag;

  bnc_qr_sub #(
      .TAG_W(SUB_TAG_W)
  ) u_sub (
      .i_clk          (i_clk),
      .i_advance      (advance_r),
      .i_pivot        (sub_pivot_r),
      .i_element      (sub_element_r),
      .i_tag          (sub_tag_r),
      .o_magnitude    (magnitude),
      .o_magnitude_tag(magnitude_tag),
      .o_c            (rotation_c),
      .o_s            (rotation_s),
      .o_s_diff       (rotation_s_diff),
      .o_s_sum        (rotation_s_sum),
      .o_tag          (rotation_tag)
  );

  logic magnitude_valid;
  logic [2:0] magnitude_rotation;

  always_comb begin
    magnitude_valid = 1'b0;
    magnitude_rotation = '0;
    for (int k = 0; k < QR_ROTATIONS; k++) begin
      if (phase_r == phase_t'(magnitude_tick(
              3'(k)
          ) % QR_PERIOD) && slot_valid_r[slot_back(
              slot_r, magnitude_tick(3'(k))
          )]) begin
        magnitude_valid = 1'b1;
        magnitude_rotation = 3'(k);
      end
    end
  end

  // row multiplier input
  logic mul_capture;
  logic [2:0] mul_rotation;
  qr_row_t p_row;
  qr_row_t q_row;
  qr_row_t p_row_r;
  qr_row_t q_row_r;
  pair_sum_t [NUM_LAYERS-1:1] p_a_sum_r;
  pair_sum_t [NUM_LAYERS-1:1] q_a_sum_r;
  pair_sum_t [NUM_ANT-1:0] p_b_sum_r;
  pair_sum_t [NUM_ANT-1:0] q_b_sum_r;
  logic [2:0] mul_rotation_r;
  logic mul_valid_r;

  always_comb begin
    mul_capture  = 1'b0;
    mul_rotation = '0;
    for (int k = 0; k < QR_ROTATIONS; k++) begin
      if (phase_r == phase_t'(mul_tick(3'(k)) % QR_PERIOD)) begin
        mul_capture  = 1'b1;
        mul_rotation = 3'(k);
      end
    end
  end

  assign p_row = row_read_data[P_ROW[mul_rotation]];
  assign q_row = row_read_data[Q_ROW[mul_rotation]];

  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      p_row_r <= p_row;
      q_row_r <= q_row;
      for (int column = 1; column < NUM_LAYERS; column++) begin
        p_a_sum_r[column] <= pair_sum(p_row.a[column]);
        q_a_sum_r[column] <= pair_sum(q_row.a[column]);
      end
      for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
        p_b_sum_r[antenna] <= pair_sum(p_row.b[antenna]);
        q_b_sum_r[antenna] <= pair_sum(q_row.b[antenna]);
      end
      mul_rotation_r <= mul_rotation;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mul_valid_r <= 1'b0;
    end else if (advance_r) begin
      mul_valid_r <= mul_capture && slot_valid_r[slot_back(slot_r, mul_tick(mul_rotation))];
    end
  end

  // seven row multipliers, three on a and four on h^h, with the sum re + im of
  // every element formed as the rows are captured
  cplx_t unit_p_in[UNITS_A];
  cplx_t unit_q_in[UNITS_A];
  pair_sum_t unit_p_sum[UNITS_A];
  pair_sum_t unit_q_sum[UNITS_A];
  cplx_t unit_p_out[UNITS_A];
  cplx_t unit_q_out[UNITS_A];
  cplx_t b_p_out[NUM_ANT];
  cplx_t b_q_out[NUM_ANT];

  always_comb begin
    for (int unit = 0; unit < UNITS_A; unit++) begin
      unit_p_in[unit]  = '0;
      unit_q_in[unit]  = '0;
      unit_p_sum[unit] = '0;
      unit_q_sum[unit] = '0;
      for (int column = 1; column < NUM_LAYERS; column++) begin
        if (column == P_ROW[mul_rotation_r] + 1 + unit) begin
          unit_p_in[unit]  = p_row_r.a[column];
          unit_q_in[unit]  = q_row_r.a[column];
          unit_p_sum[unit] = p_a_sum_r[column];
          unit_q_sum[unit] = q_a_sum_r[column];
        end
      end
    end
  end

  for (genvar unit = 0; unit < UNITS_A; unit++) begin : g_unit_a
    bnc_qr_rot u_rot (
        .i_clk    (i_clk),
        .i_advance(advance_r),
        .i_c      (rotation_c),
        .i_s_re   (rotation_s.re),
        .i_s_diff (rotation_s_diff),
        .i_s_sum  (rotation_s_sum),
        .i_p      (unit_p_in[unit]),
        .i_q      (unit_q_in[unit]),
        .i_p_sum  (unit_p_sum[unit]),
        .i_q_sum  (unit_q_sum[unit]),
        .o_p      (unit_p_out[unit]),
        .o_q      (unit_q_out[unit])
    );
  end

  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_unit_b
    bnc_qr_rot u_rot (
        .i_clk    (i_clk),
        .i_advance(advance_r),
        .i_c      (rotation_c),
        .i_s_re   (rotation_s.re),
        .i_s_diff (rotation_s_diff),
        .i_s_sum  (rotation_s_sum),
        .i_p      (p_row_r.b[antenna]),
        .i_q      (q_row_r.b[antenna]),
        .i_p_sum  (p_b_sum_r[antenna]),
        .i_q_sum  (q_b_sum_r[antenna]),
        .o_p      (b_p_out[antenna]),
        .o_q      (b_q_out[antenna])
    );
  end

  logic [QR_LMUL-1:0][2:0] rotation_delay_r;

  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      rotation_delay_r <= {rotation_delay_r[QR_LMUL-2:0], mul_rotation_r};
    end
  end

  // rotated rows back in column order, the pivot row with its new diagonal
  logic [2:0] out_rotation;
  qr_row_t p_rotated;
  qr_row_t q_rotated;

  assign out_rotation = rotation_delay_r[QR_LMUL-1];

  always_comb begin
    for (int column = 0; column < NUM_LAYERS; column++) begin
      p_rotated.a[column] = '0;
      q_rotated.a[column] = '0;
      if (column == P_ROW[out_rotation]) begin
        p_rotated.a[column].re = magnitude_history_r[DIAG_DELAY-1];
      end
      for (int unit = 0; unit < UNITS_A; unit++) begin
        if (column == P_ROW[out_rotation] + 1 + unit) begin
          p_rotated.a[column] = unit_p_out[unit];
          q_rotated.a[column] = unit_q_out[unit];
        end
      end
    end
    for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
      p_rotated.b[antenna] = b_p_out[antenna];
      q_rotated.b[antenna] = b_q_out[antenna];
    end
  end

  // row memory ports by phase
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      row_read[row] = 1'b0;
      row_read_addr[row] = '0;
      row_write[row] = 1'b0;
      row_write_addr[row] = '0;
      row_write_data[row] = entry_row[row];
      if (phase_r == phase_t'(QR_ENTRY_WRITE % QR_PERIOD)) begin
        row_write_addr[row] = slot_back(slot_r, QR_ENTRY_WRITE);
        row_write[row] = slot_valid_r[row_write_addr[row]];
      end
      for (int k = 0; k < QR_ROTATIONS; k++) begin
        if (reads_row(3'(k), row) && phase_r == phase_t'((mul_tick(3'(k)) - 1) % QR_PERIOD)) begin
          row_read_addr[row] = slot_back(slot_r, mul_tick(3'(k)) - 1);
          row_read[row] = slot_valid_r[row_read_addr[row]];
        end
        if ((sub_pivot_row(
                3'(k)
            ) == row || sub_element_row(
                3'(k)
            ) == row) && phase_r == phase_t'((SUB_TICK[k] - 1) % QR_PERIOD)) begin
          row_read_addr[row] = slot_back(slot_r, SUB_TICK[k] - 1);
          row_read[row] = slot_valid_r[row_read_addr[row]];
        end
        if (writes_row(3'(k), row) && phase_r == phase_t'(write_tick(3'(k)) % QR_PERIOD)) begin
          row_write_addr[row] = slot_back(slot_r, write_tick(3'(k)));
          row_write[row] = slot_valid_r[row_write_addr[row]];
          row_write_data[row] = P_ROW[k] == row ? p_rotated : q_rotated;
        end
      end
      if (row < 2 && phase_r == phase_t'((OUT_TICK - 1) % QR_PERIOD)) begin
        row_read_addr[row] = slot_back(slot_r, OUT_TICK - 1);
        row_read[row] = slot_valid_r[row_read_addr[row]];
      end
      row_read[row]  = row_read[row] & advance_r;
      row_write[row] = row_write[row] & advance_r;
    end
  end

  // output assembly
  logic out_tick;
  qr_slot_t out_slot;
  mant_t r44_re;
  mant_t r44_im;
  logic r44_error;
  qr_out_t out_r;
  logic out_valid_r;
  logic out_valid_nxt;

  assign out_tick = phase_r == phase_t'(OUT_TICK % QR_PERIOD);
  assign out_slot = slot_back(slot_r, OUT_TICK);
  assign r44_re = q_rotated.a[3].re;
  assign r44_im = q_rotated.a[3].im;
  assign r44_error = imag_out_of_bound(r44_im);
  assign out_valid_nxt = advance_r ? out_tick & slot_valid_r[out_slot] : out_valid_r;

  always_ff @(posedge i_clk) begin
    if (advance_r && out_tick) begin
      out_r.tag <= tag_file[out_slot];
      out_r.exponent <= exponent_file[out_slot];
      out_r.r_diag[0] <= row_read_data[0].a[0].re;
      out_r.r_diag[1] <= row_read_data[1].a[1].re;
      out_r.r_diag[2] <= p_rotated.a[2].re;
      out_r.r_diag[3] <= r44_re < 0 ? '0 : magnitude_of(r44_re);
      out_r.r_offdiag[0] <= row_read_data[0].a[1];
      out_r.r_offdiag[1] <= row_read_data[0].a[2];
      out_r.r_offdiag[2] <= row_read_data[0].a[3];
      out_r.r_offdiag[3] <= row_read_data[1].a[2];
      out_r.r_offdiag[4] <= row_read_data[1].a[3];
      out_r.r_offdiag[5] <= p_rotated.a[3];
      out_r.z[0] <= row_read_data[0].b;
      out_r.z[1] <= row_read_data[1].b;
      out_r.z[2] <= p_rotated.b;
      out_r.z[3] <= q_rotated.b;
      out_r.pivot_error <= pivot_error_r[out_slot] | r44_error;
    end
  end

  // slot bookkeeping. Every row memory access is qualified by the slot's valid
  // bit, which reset clears, so stale pipeline contents never write a row.
  qr_slot_t pivot_slot;

  assign pivot_slot = sub_slot;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slot_valid_r  <= '0;
      pivot_error_r <= '0;
      out_valid_r   <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
      if (advance_r && phase_r == '0) begin
        slot_valid_r[slot_r]  <= accept;
        pivot_error_r[slot_r] <= 1'b0;
      end
      if (advance_r && pivot_check_en && imag_out_of_bound(pivot_check)) begin
        pivot_error_r[pivot_slot] <= 1'b1;
      end
    end
  end

  // Output buffer of two entries that shift toward the head, so o_data comes
  // straight from a register. The pipeline holds when a result could not be
  // taken. port_valid_r drives only the port gate.
  localparam int COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [COUNT_W-1:0] OUT_FULL = COUNT_W'(OUT_DEPTH);

  logic out_push;
  logic out_pop;
  logic [COUNT_W-1:0] out_count;
  logic [COUNT_W-1:0] out_count_nxt;
  logic port_valid_r;
  qr_out_t out_head_r;
  qr_out_t out_tail_r;
  logic out_head_load;
  logic out_tail_load;

  assign out_push = out_valid_r & advance_r;
  assign out_pop  = (out_count != '0) & i_ready & rst_n;

  always_comb begin
    out_count_nxt = out_count;
    if (out_push && !out_pop) begin
      out_count_nxt = out_count + 1'b1;
    end else if (out_pop && !out_push) begin
      out_count_nxt = out_count - 1'b1;
    end
  end

  assign advance_nxt = !(out_valid_nxt && out_count_nxt == OUT_FULL);

  assign out_head_load = out_count == OUT_FULL ? out_pop : out_push && (out_count == '0 || out_pop);
  assign out_tail_load = out_push && out_count_nxt == OUT_FULL;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_count <= '0;
      port_valid_r <= 1'b0;
    end else begin
      out_count <= out_count_nxt;
      port_valid_r <= out_count_nxt != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_head_load) begin
      out_head_r <= out_count == OUT_FULL ? out_tail_r : out_r;
    end
    if (out_tail_load) begin
      out_tail_r <= out_r;
    end
  end

  assign o_valid = port_rst_n & port_valid_r;
  assign o_data  = out_head_r;

  assign unused_in_tag = ^{in_r.tag, in_r.exponent, magnitude_tag[4]};

  // assertions
  if (!schedule_ok()) begin : g_schedule_check
    $error("bnc_qr schedule has a port conflict or exceeds the slot count");
  end

  logic out_stalled_r;
  qr_out_t out_data_last_r;

  always_ff @(posedge i_clk) begin
    out_stalled_r <= o_valid & ~i_ready;
    out_data_last_r <= o_data;
  end

  assert property (@(posedge i_clk) disable iff (!rst_n) !out_push || out_count != OUT_FULL);
  assert property (@(posedge i_clk) disable iff (!rst_n) out_count <= OUT_FULL);
  assert property (@(posedge i_clk) disable iff (!rst_n) port_valid_r == (out_count != '0));
  assert property (@(posedge i_clk) disable iff (!rst_n) !out_stalled_r || o_valid);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !out_stalled_r || o_data == out_data_last_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) o_ready == (advance_r && phase_r == '0));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(advance_r && pivot_check_en && slot_valid_r[pivot_slot]) || (!imag_out_of_bound(
      pivot_check
  )));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(advance_r && out_tick && slot_valid_r[out_slot]) || (!r44_error));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      !mul_valid_r || (rotation_tag[3:0] == {mul_rotation_r, 1'b1}));

  // nothing to eliminate gives the identity rotation, up to the pivot sign
  localparam logic signed [COEF_W-1:0] COEF_ONE = COEF_W'(1 <<< COEF_FRAC);

  logic identity_rotation;

  assign identity_rotation = rotation_s == '0
      && (rotation_c == COEF_ONE || rotation_c == -COEF_ONE);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(mul_valid_r && rotation_tag[4]) || identity_rotation);

  // every rotation is unitary within the coefficient rounding
  localparam longint UNIT = longint'(1) <<< (2 * COEF_FRAC);
  localparam longint UNIT_TOLERANCE = longint'(1) <<< (2 * COEF_FRAC - 18);

  longint unit_norm;

  assign unit_norm = longint'(rotation_c) * longint'(rotation_c)
      + longint'(rotation_s.re) * longint'(rotation_s.re)
      + longint'(rotation_s.im) * longint'(rotation_s.im);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      !mul_valid_r || (unit_norm - UNIT < UNIT_TOLERANCE && UNIT - unit_norm < UNIT_TOLERANCE));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      !magnitude_valid || (magnitude >= 0 && magnitude_tag[3:0] == {magnitude_rotation, 1'b1}));

  logic diag_nonnegative;

  always_comb begin
    diag_nonnegative = 1'b1;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      diag_nonnegative &= !o_data.r_diag[layer][MANT_W-1];
    end
  end

  assert property (@(posedge i_clk) disable iff (!rst_n) !o_valid || diag_nonnegative);

endmodule
