module bnc_backsub
  import bnc_pkg::*;
  import bnc_weights_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_qr_valid,
    output logic o_qr_ready,
    input qr_out_t i_qr_data,
    input logic i_h_valid,
    output logic o_h_ready,
    input h_pass_t i_h_data,
    output logic o_wr_valid,
    input logic i_wr_ready,
    output weight_tag_t o_wr_tag,
    output weight_entry_t o_wr_data
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  // The handshake outputs are gated by a reset copy of their own, because rst_n
  // reaches every register of the unit through a buffer tree too slow for the port.
  // The copy drives only the three gates.
  logic port_rst_n;

  bnc_reset_stage u_port_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (port_rst_n)
  );

  localparam int POST_START = 28;
  localparam int OUT_DEPTH = 8;
  localparam int OUT_W = $bits(weight_tag_t) + $bits(weight_entry_t);
  localparam int COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int Z_SHIFT = MANT_FRAC - X_FRAC;

  // tick phases relative to acceptance at phase 0
  localparam logic [2:0] PHASE_COLUMNS = 3'd6;
  localparam logic [2:0] PHASE_R3 = 3'd6;
  localparam logic [2:0] PHASE_R2 = 3'd7;
  localparam logic [2:0] PHASE_R1 = 3'd0;
  localparam logic [2:0] PHASE_R0 = 3'd1;
  localparam logic [2:0] PHASE_LOAD_R2 = 3'd5;
  localparam logic [2:0] PHASE_LOAD_R1 = 3'd2;

  typedef struct packed {
    logic [RECIP_W-1:0]       mantissa;
    logic [RECIP_SHIFT_W-1:0] shift;
    logic                     zero;
  } recip_t;

  // z from 21 to 18 fraction bits, rounded half up
  function automatic partial_t to_partial(cplx_t value);
    partial_t result;
    logic signed [P_W-1:0] re;
    logic signed [P_W-1:0] im;
    re = P_W'(value.re);
    im = P_W'(value.im);
    result.re = (re + (1 <<< (Z_SHIFT - 1))) >>> Z_SHIFT;
    result.im = (im + (1 <<< (Z_SHIFT - 1))) >>> Z_SHIFT;
    return result;
  endfunction

  // phase counter and admission
  logic [2:0] phase_r;
  logic qr_held_r;
  logic h_held_r;
  qr_out_t qr_hold_r;
  h_pass_t h_hold_r;
  logic qr_take;
  logic h_take;
  logic qr_ready_r;
  logic h_ready_r;
  logic accept;
  logic credit;
  logic [COUNT_W-1:0] in_flight_r;
  logic [COUNT_W-1:0] out_count;
  logic out_push;
  logic out_push_ready;
  logic [POST_START:0] pipe_r;

  // The two inputs are taken into holding registers one at a time, so that neither
  // ready waits on the other valid. The array takes both together at phase 0.
  // Each ready leaves from a copy of its own, so that the port does not carry the
  // hold enables.
  assign credit = 32'(in_flight_r) + 32'(out_count) < OUT_DEPTH;
  assign accept = phase_r == '0 && qr_held_r && h_held_r && credit;
  assign qr_take = i_qr_valid && rst_n && !qr_held_r;
  assign h_take = i_h_valid && rst_n && !h_held_r;
  assign o_qr_ready = port_rst_n && qr_ready_r;
  assign o_h_ready = port_rst_n && h_ready_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      qr_ready_r <= 1'b1;
      h_ready_r  <= 1'b1;
    end else begin
      qr_ready_r <= !(qr_take || (qr_held_r && !accept));
      h_ready_r  <= !(h_take || (h_held_r && !accept));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= '0;
      qr_held_r <= 1'b0;
      h_held_r <= 1'b0;
      in_flight_r <= '0;
      pipe_r <= '0;
    end else begin
      if (qr_take) begin
        qr_held_r <= 1'b1;
      end else if (accept) begin
        qr_held_r <= 1'b0;
      end
      if (h_take) begin
        h_held_r <= 1'b1;
      end else if (accept) begin
        h_held_r <= 1'b0;
      end
      phase_r <= phase_r + 1'b1;
      pipe_r  <= {pipe_r[POST_START-1:0], accept};
      if (accept && !out_push) begin
        in_flight_r <= in_flight_r + 1'b1;
      end else if (out_push && !accept) begin
        in_flight_r <= in_flight_r - 1'b1;
      end
    end
  end

  // inputs and the stages that keep them for the later cells
  qr_out_t in_r;
  logic unused_in;
  h_pass_t h_stage_r[3];
  h_pass_t h_in_r;
  cplx_t r01_stage_r[2];
  cplx_t r02_stage_r;
  cplx_t r12_stage_r;

  always_ff @(posedge i_clk) begin
    if (qr_take) begin
      qr_hold_r <= i_qr_data;
    end
    if (h_take) begin
      h_hold_r <= i_h_data;
    end
    if (accept) begin
      in_r   <= qr_hold_r;
      h_in_r <= h_hold_r;
    end
    if (phase_r == '0) begin
      h_stage_r[0] <= h_in_r;
      h_stage_r[1] <= h_stage_r[0];
      h_stage_r[2] <= h_stage_r[1];
      r01_stage_r[0] <= in_r.r_offdiag[offdiag_index(0, 1)];
      r01_stage_r[1] <= r01_stage_r[0];
      r02_stage_r <= in_r.r_offdiag[offdiag_index(0, 2)];
      r12_stage_r <= in_r.r_offdiag[offdiag_index(1, 2)];
    end
  end

  assign unused_in = ^{in_r.tag, in_r.exponent, in_r.pivot_error, pipe_r[POST_START]};

  // reciprocals of the diagonal, r44 first
  logic recip_in_valid;
  logic [MANT_W-1:0] recip_in;
  logic recip_out_valid;
  recip_t recip_out;
  recip_t rinv_r[NUM_LAYERS];
  recip_t rinv1_local_r;
  recip_t rinv0_local_r;

  always_comb begin
    recip_in_valid = pipe_r[0] | pipe_r[1] | pipe_r[2] | pipe_r[3];
    case (phase_r)
      3'd1: recip_in = in_r.r_diag[3];
      3'd2: recip_in = in_r.r_diag[2];
      3'd3: recip_in = in_r.r_diag[1];
      default: recip_in = in_r.r_diag[0];
    endcase
  end

  bnc_recip #(
      .IN_WIDTH (MANT_W),
      .OUT_WIDTH(RECIP_W),
      .SEED_BITS(8)
  ) u_recip (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_valid   (recip_in_valid),
      .i_value   (recip_in),
      .o_valid   (recip_out_valid),
      .o_mantissa(recip_out.mantissa),
      .o_shift   (recip_out.shift),
      .o_zero    (recip_out.zero)
  );

  always_ff @(posedge i_clk) begin
    case (phase_r)
      PHASE_R3: rinv_r[3] <= recip_out;
      PHASE_R2: rinv_r[2] <= recip_out;
      PHASE_R1: rinv_r[1] <= recip_out;
      PHASE_R0: rinv_r[0] <= recip_out;
      default:  ;
    endcase
    if (phase_r == PHASE_R1) begin
      rinv1_local_r <= rinv_r[1];
    end
    if (phase_r == PHASE_R0) begin
      rinv0_local_r <= rinv_r[0];
    end
  end

  // columns of z, one per tick
  cplx_t [NUM_LAYERS-1:0][NUM_ANT-1:0] column_hold_r;
  logic [1:0] column_b3_r;
  logic [1:0] column_c3;
  cplx_t r_col3_r[3];
  cplx_t r_col2_r[2];
  cplx_t r_col1_r;

  assign column_c3 = 2'(phase_r - 3'd1);

  // The column of b3 is phase_r + 1, kept in a register of its own so that the
  // select of the boundary cell's input does not wait on the phase counter's fanout.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      column_b3_r <= 2'd1;
    end else begin
      column_b3_r <= 2'(phase_r + 3'd2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r == PHASE_COLUMNS) begin
      column_hold_r <= in_r.z;
    end
    if (phase_r == '0) begin
      r_col3_r[0] <= in_r.r_offdiag[offdiag_index(0, 3)];
      r_col3_r[1] <= in_r.r_offdiag[offdiag_index(1, 3)];
      r_col3_r[2] <= in_r.r_offdiag[offdiag_index(2, 3)];
    end
    if (phase_r == PHASE_LOAD_R2) begin
      r_col2_r[0] <= r02_stage_r;
      r_col2_r[1] <= r12_stage_r;
    end
    if (phase_r == PHASE_LOAD_R1) begin
      r_col1_r <= r01_stage_r[1];
    end
  end

  // systolic array, boundary cells b0..b3 and internal cells c(i,j)
  x_t x3;
  x_t x2;
  x_t x1;
  x_t x0;
  partial_t p23;
  partial_t p13;
  partial_t p03;
  partial_t p12;
  partial_t p02;
  partial_t p01;
  partial_t p13_r[2];
  partial_t p03_r[2];
  partial_t p02_r[2];

  bnc_backsub_boundary u_b3 (
      .i_clk     (i_clk),
      .i_p       (to_partial(column_hold_r[3][column_b3_r])),
      .i_mantissa(rinv_r[3].mantissa),
      .i_shift   (rinv_r[3].shift),
      .i_zero    (rinv_r[3].zero),
      .o_x       (x3)
  );

  bnc_backsub_cell u_c23 (
      .i_clk(i_clk),
      .i_p  (to_partial(column_hold_r[2][column_c3])),
      .i_x  (x3),
      .i_r  (r_col3_r[2]),
      .o_p  (p23)
  );

  bnc_backsub_cell u_c13 (
      .i_clk(i_clk),
      .i_p  (to_partial(column_hold_r[1][column_c3])),
      .i_x  (x3),
      .i_r  (r_col3_r[1]),
      .o_p  (p13)
  );

  bnc_backsub_cell u_c03 (
      .i_clk(i_clk),
      .i_p  (to_partial(column_hold_r[0][column_c3])),
      .i_x  (x3),
      .i_r  (r_col3_r[0]),
      .o_p  (p03)
  );

  bnc_backsub_boundary u_b2 (
      .i_clk     (i_clk),
      .i_p       (p23),
      .i_mantissa(rinv_r[2].mantissa),
      .i_shift   (rinv_r[2].shift),
      .i_zero    (rinv_r[2].zero),
      .o_x       (x2)
  );

  always_ff @(posedge i_clk) begin
    p13_r[0] <= p13;
    p13_r[1] <= p13_r[0];
    p03_r[0] <= p03;
    p03_r[1] <= p03_r[0];
    p02_r[0] <= p02;
    p02_r[1] <= p02_r[0];
  end

  bnc_backsub_cell u_c12 (
      .i_clk(i_clk),
      .i_p  (p13_r[1]),
      .i_x  (x2),
      .i_r  (r_col2_r[1]),
      .o_p  (p12)
  );

  bnc_backsub_cell u_c02 (
      .i_clk(i_clk),
      .i_p  (p03_r[1]),
      .i_x  (x2),
      .i_r  (r_col2_r[0]),
      .o_p  (p02)
  );

  bnc_backsub_boundary u_b1 (
      .i_clk     (i_clk),
      .i_p       (p12),
      .i_mantissa(rinv1_local_r.mantissa),
      .i_shift   (rinv1_local_r.shift),
      .i_zero    (rinv1_local_r.zero),
      .o_x       (x1)
  );

  bnc_backsub_cell u_c01 (
      .i_clk(i_clk),
      .i_p  (p02_r[1]),
      .i_x  (x1),
      .i_r  (r_col1_r),
      .o_p  (p01)
  );

  bnc_backsub_boundary u_b0 (
      .i_clk     (i_clk),
      .i_p       (p01),
      .i_mantissa(rinv0_local_r.mantissa),
      .i_shift   (rinv0_local_r.shift),
      .i_zero    (rinv0_local_r.zero),
      .o_x       (x0)
  );

  // align the rows of each column and collect w
  localparam int DELAY3 = 15;
  localparam int DELAY2 = 10;
  localparam int DELAY1 = 5;

  x_t x3_delay_r[DELAY3];
  x_t x2_delay_r[DELAY2];
  x_t x1_delay_r[DELAY1];
  x_t [NUM_LAYERS-1:0][NUM_ANT-1:0] w_col_r;

  always_ff @(posedge i_clk) begin
    x3_delay_r[0] <= x3;
    x2_delay_r[0] <= x2;
    x1_delay_r[0] <= x1;
    for (int stage = 1; stage < DELAY3; stage++) begin
      x3_delay_r[stage] <= x3_delay_r[stage-1];
    end
    for (int stage = 1; stage < DELAY2; stage++) begin
      x2_delay_r[stage] <= x2_delay_r[stage-1];
    end
    for (int stage = 1; stage < DELAY1; stage++) begin
      x1_delay_r[stage] <= x1_delay_r[stage-1];
    end
    if (phase_r[2] == 1'b0) begin
      w_col_r[3][phase_r[1:0]] <= x3_delay_r[DELAY3-1];
      w_col_r[2][phase_r[1:0]] <= x2_delay_r[DELAY2-1];
      w_col_r[1][phase_r[1:0]] <= x1_delay_r[DELAY1-1];
      w_col_r[0][phase_r[1:0]] <= x0;
    end
  end

  // g, noise gains and the block exponent
  logic post_valid;
  weight_tag_t post_tag;
  weight_entry_t post_entry;

  bnc_backsub_post u_post (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_start    (pipe_r[POST_START-1]),
      .i_w        (w_col_r),
      .i_h        (h_stage_r[2].h),
      .i_noise_var(h_stage_r[2].noise_var),
      .i_exponent (h_stage_r[2].exponent),
      .i_tag      (h_stage_r[2].tag),
      .o_valid    (post_valid),
      .o_tag      (post_tag),
      .o_entry    (post_entry)
  );

  assign out_push = post_valid;

  // Output queue. It keeps the eight-entry RAM and three prefetch slots of
  // bnc_fifo with the same handshake timing, but the slots shift toward slot 0
  // on every pop, so o_wr_data leaves a register with no read selection after it.
  localparam int QUEUE_PTR_W = $clog2(OUT_DEPTH);
  localparam int PREFETCH_DEPTH = 3;
  localparam int PREFETCH_W = 2;
  localparam logic [COUNT_W-1:0] OUT_FULL = COUNT_W'(OUT_DEPTH);

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push_ready_r;
  logic pop_valid_r;
  logic wr_valid_r;
  logic [QUEUE_PTR_W-1:0] ram_write_ptr_r;
  logic [QUEUE_PTR_W-1:0] ram_read_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic read_pending_r;
  logic [OUT_W-1:0] ram_rdata;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [PREFETCH_W-1:0] prefetch_count_r;
  logic [PREFETCH_W-1:0] prefetch_count_nxt;
  logic [PREFETCH_W-1:0] prefetch_slot;
  logic prefetch_write;
  logic prefetch_full;
  logic [OUT_W-1:0] push_data;
  logic [OUT_W-1:0] prefetch_wdata;
  logic [OUT_W-1:0] prefetch_r[PREFETCH_DEPTH];

  assign push_data = {post_tag, post_entry};
  assign out_push_ready = push_ready_r && rst_n;
  assign push = out_push && out_push_ready;
  assign pop = pop_valid_r && rst_n && i_wr_ready;
  assign out_count = count_r;
  assign o_wr_valid = wr_valid_r && port_rst_n;
  assign {o_wr_tag, o_wr_data} = prefetch_r[0];

  // occupancy
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // A push skips the RAM while nothing older is stored or in flight there. One
  // read stays in flight while the consumer pops every cycle, so i_wr_ready
  // never reaches the RAM read enable.
  assign prefetch_full = prefetch_count_r == PREFETCH_W'(PREFETCH_DEPTH);
  assign bypass = push && ram_count_r == '0 && !read_pending_r && !prefetch_full;
  assign ram_write = push && !bypass;
  assign ram_read = ram_count_r != '0 &&
      32'(prefetch_count_r) + 32'(read_pending_r) < PREFETCH_DEPTH;
  assign prefetch_write = bypass || read_pending_r;
  assign prefetch_wdata = read_pending_r ? ram_rdata : push_data;
  assign prefetch_slot = prefetch_count_r - PREFETCH_W'(pop);

  always_comb begin
    prefetch_count_nxt = prefetch_count_r;
    if (prefetch_write && !pop) begin
      prefetch_count_nxt = prefetch_count_r + 1'b1;
    end else if (pop && !prefetch_write) begin
      prefetch_count_nxt = prefetch_count_r - 1'b1;
    end
  end

  bnc_ram_1r1w #(
      .DEPTH  (OUT_DEPTH),
      .WIDTH  (OUT_W),
      .OUT_REG(1'b0)
  ) u_out_ram (
      .i_clk  (i_clk),
      .i_we   (ram_write),
      .i_waddr(ram_write_ptr_r),
      .i_wdata(push_data),
      .i_re   (ram_read),
      .i_raddr(ram_read_ptr_r),
      .o_rdata(ram_rdata)
  );

  // wr_valid_r is the port copy of pop_valid_r. Both are kept, or synthesis
  // merges them and hangs the pop logic on the port.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pop_valid_r <= 1'b0;
      wr_valid_r  <= 1'b0;
    end else begin
      pop_valid_r <= prefetch_count_nxt != '0;
      wr_valid_r  <= prefetch_count_nxt != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_r <= '0;
      push_ready_r <= 1'b1;
      ram_write_ptr_r <= '0;
      ram_read_ptr_r <= '0;
      ram_count_r <= '0;
      read_pending_r <= 1'b0;
      prefetch_count_r <= '0;
    end else begin
      count_r <= count_nxt;
      push_ready_r <= count_nxt != OUT_FULL;
      if (ram_write) begin
        ram_write_ptr_r <= ram_write_ptr_r + 1'b1;
      end
      if (ram_read) begin
        ram_read_ptr_r <= ram_read_ptr_r + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count_r <= ram_count_r + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_r <= ram_count_r - 1'b1;
      end
      read_pending_r <= ram_read;
      prefetch_count_r <= prefetch_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < PREFETCH_DEPTH; slot++) begin
      if (prefetch_write && prefetch_slot == PREFETCH_W'(slot)) begin
        prefetch_r[slot] <= prefetch_wdata;
      end else if (pop && slot < PREFETCH_DEPTH - 1) begin
        prefetch_r[slot] <= prefetch_r[slot+1];
      end
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n) !out_push || out_push_ready);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !accept || (qr_hold_r.tag == h_hold_r.tag && qr_hold_r.exponent == h_hold_r.exponent));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      qr_held_r && !accept |=> qr_held_r && $stable(qr_hold_r));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      h_held_r && !accept |=> h_held_r && $stable(h_hold_r));
  assert property (@(posedge i_clk) disable iff (!rst_n) !pipe_r[5] || recip_out_valid);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      32'(in_flight_r) + 32'(out_count) <= OUT_DEPTH);
  assert property (@(posedge i_clk) disable iff (!rst_n) column_b3_r == 2'(phase_r + 3'd1));
  assert property (@(posedge i_clk) disable iff (!rst_n) qr_ready_r == !qr_held_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) h_ready_r == !h_held_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) count_r <= OUT_FULL);
  assert property (@(posedge i_clk) disable iff (!rst_n) !pop || count_r != '0);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      count_r == ram_count_r + COUNT_W'(read_pending_r) + COUNT_W'(prefetch_count_r));
  assert property (@(posedge i_clk) disable iff (!rst_n) !(prefetch_write && !pop && prefetch_full));
  assert property (@(posedge i_clk) disable iff (!rst_n) pop_valid_r == (prefetch_count_r != '0));
  assert property (@(posedge i_clk) disable iff (!rst_n) wr_valid_r == pop_valid_r);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable({o_wr_tag, o_wr_data}));

endmodule
