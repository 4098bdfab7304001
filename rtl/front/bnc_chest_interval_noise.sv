module bnc_chest_interval_noise
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic         [CHEST_LANES-1:0]                     i_block_valid,
    input  logic         [CHEST_LANES-1:0]                     i_block_frame,
    input  logic         [CHEST_LANES-1:0][    INTERVAL_W-1:0] i_block_slot,
    input  logic         [CHEST_LANES-1:0][      ENERGY_W-1:0] i_block_energy,
    input  logic         [CHEST_LANES-1:0][NOISE_WEIGHT_W-1:0] i_block_weight,
    input  interval_t    [            1:0][ INTERVALS_MAX-1:0] i_table,
    input  chest_frame_t [            1:0]                     i_frames,
    input  logic         [            1:0]                     i_open,
    input  logic                                               i_zero_valid,
    input  ring_addr_t                                         i_zero_entry,
    output logic                                               o_wr_valid,
    output ring_addr_t                                         o_wr_entry,
    output logic         [NOISE_VAR_W-1:0]                     o_wr_data,
    input  logic                                               i_clear,
    input  logic                                               i_clear_frame,
    output logic         [            1:0]                     o_busy
);

  localparam int SUM_W = ENERGY_W + NOISE_WEIGHT_W;
  localparam int QUEUE_DEPTH = 2;
  localparam int COUNT_W = 2;
  localparam int PENDING_W = INTERVAL_W + 1;
  localparam logic [COUNT_W-1:0] LAST_BLOCK = COUNT_W'(NUM_ANT - 1);

  typedef struct packed {
    logic                      frame;
    logic [INTERVAL_W-1:0]     slot;
    logic [ENERGY_W-1:0]       energy;
    logic [NOISE_WEIGHT_W-1:0] weight;
  } block_sum_t;

  typedef struct packed {
    logic                   frame;
    logic [INTERVAL_W-1:0]  slot;
    logic [NOISE_VAR_W-1:0] noise_var;
  } interval_noise_t;

  typedef enum logic [1:0] {
    WRITER_IDLE,
    WRITER_LOAD,
    WRITER_WRITE
  } writer_state_e;

  // one held block per lane
  logic [CHEST_LANES-1:0] held_r;
  block_sum_t [CHEST_LANES-1:0] held_data_r;
  logic issue;
  logic issue_lane;
  block_sum_t issued;
  logic [COUNT_W-1:0] issued_count;

  // read-modify-write of the interval sums
  logic [1:0][NOISE_SLOTS-1:0][COUNT_W-1:0] count_r;
  logic [2:0] stage_valid_r;
  block_sum_t [1:0] stage_data_r;
  logic [1:0] stage_first_r;
  logic [1:0] stage_complete_r;
  logic [SUM_W-1:0] sum_rdata;
  block_sum_t total_r;
  logic total_complete_r;
  logic [NOISE_ADDR_W-1:0] total_addr;

  // division
  logic divide_push_ready;
  logic divide_valid;
  block_sum_t divide_head;
  logic divide_start;
  logic dividing_r;
  logic divided;
  logic [NOISE_VAR_W-1:0] quotient;
  logic divide_frame_r;
  logic [INTERVAL_W-1:0] divide_slot_r;
  logic result_push_ready;
  logic result_valid;
  logic result_pop;
  interval_noise_t result_in;
  interval_noise_t result_head;

  // writer
  writer_state_e writer_state_r;
  logic writer_frame_r;
  logic writer_lost_r;
  sc_t writer_first_r;
  sc_t writer_left_r;
  ring_addr_t writer_base_r;
  ring_addr_t writer_entry_r;
  logic [NOISE_VAR_W-1:0] writer_value_r;
  logic [RING_W:0] writer_start;
  logic writer_write;
  logic writer_done;
  logic [1:0][PENDING_W-1:0] pending_r;

  // blocks wait until the sum pipeline is empty, so a sum is written before its next read
  assign issue = |held_r && stage_valid_r == '0 && divide_push_ready;
  assign issue_lane = !held_r[0];
  assign issued = held_data_r[issue_lane];
  assign issued_count = count_r[issued.frame][issued.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int lane = 0; lane < CHEST_LANES; lane++) begin
        if (i_block_valid[lane]) begin
          held_r[lane] <= 1'b1;
        end else if (issue && issue_lane == 1'(lane)) begin
          held_r[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < CHEST_LANES; lane++) begin
      if (i_block_valid[lane]) begin
        held_data_r[lane].frame  <= i_block_frame[lane];
        held_data_r[lane].slot   <= i_block_slot[lane];
        held_data_r[lane].energy <= i_block_energy[lane];
        held_data_r[lane].weight <= i_block_weight[lane];
      end
    end
  end

  // blocks counted per interval, the fourth completes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      if (issue) begin
        count_r[issued.frame][issued.slot] <= (issued_count == LAST_BLOCK) ? '0 : issued_count + 1'b1;
      end
      if (i_clear) begin
        count_r[i_clear_frame] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[1:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_data_r[0] <= issued;
    stage_first_r[0] <= issued_count == '0;
    stage_complete_r[0] <= issued_count == LAST_BLOCK;
    stage_data_r[1] <= stage_data_r[0];
    stage_first_r[1] <= stage_first_r[0];
    stage_complete_r[1] <= stage_complete_r[0];
  end

  // the first block of an interval ignores the stored sum, which may be an older frame's
  always_ff @(posedge i_clk) begin
    total_r.frame <= stage_data_r[1].frame;
    total_r.slot <= stage_data_r[1].slot;
    total_r.energy <= stage_data_r[1].energy + (stage_first_r[1] ? '0 : sum_rdata[SUM_W-1:NOISE_WEIGHT_W]);
    total_r.weight <= stage_data_r[1].weight + (stage_first_r[1] ? '0 : sum_rdata[NOISE_WEIGHT_W-1:0]);
    total_complete_r <= stage_complete_r[1];
  end

  assign total_addr = {total_r.frame, total_r.slot};

  bnc_ram_1r1w #(
      .DEPTH  (2 * NOISE_SLOTS),
      .WIDTH  (SUM_W),
      .OUT_REG(1'b1)
  ) u_sums (
      .i_clk  (i_clk),
      .i_we   (stage_valid_r[2] && !total_complete_r),
      .i_waddr(total_addr),
      .i_wdata({total_r.energy, total_r.weight}),
      .i_re   (issue),
      .i_raddr({issued.frame, issued.slot}),
      .o_rdata(sum_rdata)
  );

  // complete intervals wait for the divider
  bnc_fifo #(
      .WIDTH($bits(block_sum_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_divide_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(stage_valid_r[2] && total_complete_r),
      .o_push_ready(divide_push_ready),
      .i_push_data (total_r),
      .o_pop_valid (divide_valid),
      .i_pop_ready (divide_start),
      .o_pop_data  (divide_head),
      .o_count     ()
  );

  assign divide_start = divide_valid && !dividing_r && result_push_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dividing_r <= 1'b0;
    end else if (divide_start) begin
      dividing_r <= 1'b1;
    end else if (divided) begin
      dividing_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (divide_start) begin
      divide_frame_r <= divide_head.frame;
      divide_slot_r  <= divide_head.slot;
    end
  end

  bnc_chest_noise u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (divide_start),
      .i_energy   (divide_head.energy),
      .i_weight   (divide_head.weight),
      .o_valid    (divided),
      .o_noise_var(quotient)
  );

  assign result_in.frame = divide_frame_r;
  assign result_in.slot = divide_slot_r;
  assign result_in.noise_var = quotient;

  bnc_fifo #(
      .WIDTH($bits(interval_noise_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_result_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(divided),
      .o_push_ready(result_push_ready),
      .i_push_data (result_in),
      .o_pop_valid (result_valid),
      .i_pop_ready (result_pop),
      .o_pop_data  (result_head),
      .o_count     ()
  );

  // writer, one noise-bank entry per cycle over the interval, zero writes first
  assign result_pop = result_valid && writer_state_r == WRITER_IDLE;
  assign writer_start = (RING_W + 1)'(writer_base_r) + (RING_W + 1)'(writer_first_r);
  assign writer_write = writer_state_r == WRITER_WRITE && !i_zero_valid;
  assign writer_done = writer_state_r == WRITER_WRITE && (writer_lost_r || writer_write &&
      writer_left_r == SC_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_state_r <= WRITER_IDLE;
    end else begin
      case (writer_state_r)
        WRITER_IDLE: begin
          if (result_pop) begin
            writer_state_r <= WRITER_LOAD;
          end
        end
        WRITER_LOAD: begin
          writer_state_r <= WRITER_WRITE;
        end
        WRITER_WRITE: begin
          if (writer_done) begin
            writer_state_r <= WRITER_IDLE;
          end
        end
        default: writer_state_r <= WRITER_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_pop) begin
      writer_frame_r <= result_head.frame;
      writer_lost_r  <= i_frames[result_head.frame].lost;
      writer_base_r  <= i_frames[result_head.frame].base;
      writer_first_r <= i_table[result_head.frame][result_head.slot].first;
      writer_left_r  <= i_table[result_head.frame][result_head.slot].length;
      writer_value_r <= result_head.noise_var;
    end
    if (writer_state_r == WRITER_LOAD) begin
      writer_entry_r <= (writer_start >= (RING_W + 1)'(RING_ENTRIES)) ?
          RING_W'(writer_start - (RING_W + 1)'(RING_ENTRIES)) : RING_W'(writer_start);
    end
    if (writer_write) begin
      writer_entry_r <= (writer_entry_r == RING_W'(RING_ENTRIES - 1)) ? '0 : writer_entry_r + 1'b1;
      writer_left_r  <= writer_left_r - 1'b1;
    end
  end

  assign o_wr_valid = i_zero_valid || writer_write && !writer_lost_r;
  assign o_wr_entry = i_zero_valid ? i_zero_entry : writer_entry_r;
  assign o_wr_data  = i_zero_valid ? '0 : writer_value_r;

  // intervals of each frame that are complete and not yet written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      for (int frame = 0; frame < 2; frame++) begin
        pending_r[frame] <= pending_r[frame] +
            PENDING_W'(stage_valid_r[2] && total_complete_r && total_r.frame == 1'(frame)) -
            PENDING_W'(writer_done && writer_frame_r == 1'(frame));
      end
    end
  end

  always_comb begin
    for (int frame = 0; frame < 2; frame++) begin
      o_busy[frame] = pending_r[frame] != '0;
      for (int lane = 0; lane < CHEST_LANES; lane++) begin
        o_busy[frame] |= held_r[lane] && held_data_r[lane].frame == 1'(frame);
      end
      for (int stage = 0; stage < 2; stage++) begin
        o_busy[frame] |= stage_valid_r[stage] && stage_data_r[stage].frame == 1'(frame);
      end
      o_busy[frame] |= stage_valid_r[2] && total_r.frame == 1'(frame);
    end
  end

  // assertions
  for (genvar lane = 0; lane < CHEST_LANES; lane++) begin : g_lane_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_block_valid[lane] |-> !held_r[lane] || issue && issue_lane == 1'(lane));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_block_valid[lane] |-> i_block_slot[lane] < INTERVAL_W'(INTERVALS_MAX));
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[2] && total_complete_r |-> divide_push_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) divided |-> result_push_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) divided |-> dividing_r);

  // a frame is cleared at its report with every interval complete and written
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> count_r[i_clear_frame] == '0 && !o_busy[i_clear_frame]);

  // no noise write belongs to a frame that has been reported
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writer_write |-> i_open[writer_frame_r]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writer_state_r == WRITER_WRITE && !writer_lost_r |-> writer_left_r != '0);

  for (genvar frame = 0; frame < 2; frame++) begin : g_pending_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pending_r[frame] <= PENDING_W'(INTERVALS_MAX));
  end

endmodule
