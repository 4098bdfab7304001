module bnc_chest
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  job_alloc_t  [   NUM_JOBS-1:0]                 i_jobs,
    input  logic                                          i_pilot_valid,
    input  logic        [      ANT_W-1:0]                 i_pilot_antenna,
    input  sc_t                                           i_pilot_sc,
    input  iq_t                                           i_pilot_data,
    input  logic                                          i_pilot_last,
    input  frame_cfg_t                                    i_pilot_cfg,
    output logic        [CHEST_LANES-1:0]                 o_chan_wr_valid,
    output ring_addr_t  [CHEST_LANES-1:0]                 o_chan_wr_entry,
    output logic        [CHEST_LANES-1:0][     ANT_W-1:0] o_chan_wr_antenna,
    output chan_t       [CHEST_LANES-1:0][NUM_LAYERS-1:0] o_chan_wr_data,
    output logic                                          o_noise_wr_valid,
    output ring_addr_t                                    o_noise_wr_entry,
    output logic        [NOISE_VAR_W-1:0]                 o_noise_wr_data,
    output chan_frame_t                                   o_chan_frame,
    input  logic                                          i_chan_release
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  localparam int DESPREAD_DEPTH = SC_MAX;
  localparam int FRAMES_W = $clog2(CHAN_FRAMES + 1);

  // despreading and intervals
  logic despread_valid;
  logic despread_first;
  sc_t despread_sc;
  logic [ANT_W-1:0] despread_antenna;
  frame_cfg_t despread_cfg;
  tap_iq_t despread_data;
  frame_cfg_t pending_cfg_r;
  logic value_valid;
  logic value_first;
  logic value_last;
  sc_t value_sc;
  logic [ANT_W-1:0] value_antenna;
  tap_iq_t value_data;
  logic [INTERVAL_W-1:0] value_slot;
  sc_t value_offset;
  logic value_slot_ok;
  logic value_close;
  logic table_write;
  logic [INTERVAL_W-1:0] table_index;
  interval_t table_entry;
  logic [END_ADDR_W-1:0] end_addr;

  // antennas and frames
  logic parity_r;
  logic new_frame;
  logic [NUM_ANT-1:0][INTERVAL_W-1:0] arrived_r;
  logic [NUM_ANT-1:0] antenna_done_r;
  logic [NUM_ANT-1:0] antenna_frame_r;
  interval_t [1:0][INTERVALS_MAX-1:0] table_r;
  logic [1:0][INTERVAL_W-1:0] table_count_r;
  logic [1:0] table_done_r;
  chest_frame_t [1:0] frames_r;

  // per antenna buffers
  logic [CHEST_LANES-1:0] despread_read;
  logic [CHEST_LANES-1:0] despread_select;
  sc_t [CHEST_LANES-1:0] despread_addr;
  logic [CHEST_LANES-1:0] end_read;
  logic [CHEST_LANES-1:0] end_select;
  logic [CHEST_LANES-1:0][END_ADDR_W-1:0] end_read_addr;
  tap_iq_t [NUM_ANT-1:0] despread_rdata;
  tap_iq_t [NUM_ANT-1:0] end_rdata;

  // lanes
  logic [CHEST_LANES-1:0] noise_valid;
  logic [CHEST_LANES-1:0] noise_frame;
  logic [CHEST_LANES-1:0][INTERVAL_W-1:0] noise_slot;
  logic [CHEST_LANES-1:0] wr_zero;
  logic noise_wr_valid;
  ring_addr_t noise_wr_entry;
  logic [NOISE_VAR_W-1:0] noise_wr_data;
  logic [CHEST_LANES-1:0][ENERGY_W-1:0] noise_energy;
  logic [CHEST_LANES-1:0][NOISE_WEIGHT_W-1:0] noise_weight;
  logic [CHEST_LANES-1:0] lane_done;
  logic [CHEST_LANES-1:0] lane_done_frame;
  logic [CHEST_LANES-1:0] lane_busy;
  logic [CHEST_LANES-1:0] lane_busy_frame;
  logic [CHEST_LANES-1:0] lane_busy_select;

  // ring regions, noise and reports
  logic [RING_W:0] used_r;
  ring_addr_t head_r;
  logic [RING_W:0] free_entries;
  logic [RING_W:0] head_next;
  logic region_ok;
  logic size_valid;
  sc_t size_head;
  logic [FRAMES_W-1:0] size_count;
  logic size_push_ready;
  logic [1:0][ENERGY_W-1:0] energy_r;
  logic [1:0][NOISE_WEIGHT_W-1:0] weight_r;
  logic [1:0][CHEST_LANES-1:0] finished_r;
  logic report_frame_r;
  logic dividing_r;
  logic divide_start;
  logic divide_valid;
  logic [NOISE_VAR_W-1:0] noise_var;
  chan_frame_t frame_r;
  logic [1:0] outstanding_r;
  logic [1:0] open_r;
  logic [1:0] interval_busy;

  bnc_chest_input u_input (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_pilot_valid  (i_pilot_valid),
      .i_pilot_antenna(i_pilot_antenna),
      .i_pilot_sc     (i_pilot_sc),
      .i_pilot_data   (i_pilot_data),
      .i_pilot_cfg    (i_pilot_cfg),
      .o_valid        (despread_valid),
      .o_first        (despread_first),
      .o_sc           (despread_sc),
      .o_antenna      (despread_antenna),
      .o_cfg          (despread_cfg),
      .o_re           (despread_data.re),
      .o_im           (despread_data.im)
  );

  always_ff @(posedge i_clk) begin
    if (despread_valid && despread_first && despread_antenna == '0) begin
      pending_cfg_r <= despread_cfg;
    end
  end

  bnc_chest_intervals u_intervals (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_jobs       (i_jobs),
      .i_valid      (despread_valid),
      .i_first      (despread_first),
      .i_sc         (despread_sc),
      .i_antenna    (despread_antenna),
      .i_frame_id   (despread_cfg.frame_id),
      .i_num_sc     (despread_cfg.num_sc),
      .i_data       (despread_data),
      .o_valid      (value_valid),
      .o_first      (value_first),
      .o_last       (value_last),
      .o_sc         (value_sc),
      .o_antenna    (value_antenna),
      .o_data       (value_data),
      .o_slot       (value_slot),
      .o_offset     (value_offset),
      .o_slot_ok    (value_slot_ok),
      .o_close      (value_close),
      .o_table_write(table_write),
      .o_table_index(table_index),
      .o_table_entry(table_entry)
  );

  // every value to the despread buffer; the first 24 and the last 32 of a run to the end-value store
  assign end_addr = END_ADDR_W'(value_slot * END_SLOT) + ((value_offset < SC_W'(END_HEAD)) ?
      END_ADDR_W'(value_offset) : END_ADDR_W'(END_HEAD) + END_ADDR_W'(value_offset[4:0]));

  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_antenna
    localparam int LANE = antenna % CHEST_LANES;
    localparam int SELECT = antenna / CHEST_LANES;

    logic write;

    assign write = value_valid && value_antenna == ANT_W'(antenna);

    bnc_ram_1r1w #(
        .DEPTH  (DESPREAD_DEPTH),
        .WIDTH  (2 * TAP_W),
        .OUT_REG(1'b1)
    ) u_despread (
        .i_clk  (i_clk),
        .i_we   (write && value_sc < SC_W'(DESPREAD_DEPTH)),
        .i_waddr(value_sc),
        .i_wdata(value_data),
        .i_re   (despread_read[LANE] && despread_select[LANE] == 1'(SELECT)),
        .i_raddr(despread_addr[LANE]),
        .o_rdata(despread_rdata[antenna])
    );

    bnc_ram_1r1w #(
        .DEPTH  (END_DEPTH),
        .WIDTH  (2 * TAP_W),
        .OUT_REG(1'b1)
    ) u_ends (
        .i_clk  (i_clk),
        .i_we   (write && value_slot_ok),
        .i_waddr(end_addr),
        .i_wdata(value_data),
        .i_re   (end_read[LANE] && end_select[LANE] == 1'(SELECT)),
        .i_raddr(end_read_addr[LANE]),
        .o_rdata(end_rdata[antenna])
    );

    // intervals that have fully arrived, per antenna
    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        arrived_r[antenna] <= '0;
        antenna_done_r[antenna] <= 1'b0;
        antenna_frame_r[antenna] <= 1'b1;
      end else if (write) begin
        if (value_first) begin
          arrived_r[antenna] <= INTERVAL_W'(value_close);
          antenna_frame_r[antenna] <= (antenna == 0) ? !parity_r : parity_r;
        end else if (value_close) begin
          arrived_r[antenna] <= arrived_r[antenna] + 1'b1;
        end
        antenna_done_r[antenna] <= value_last;
      end
    end
  end

  // a frame starts with antenna 0 and takes its ring region at once
  assign new_frame = value_valid && value_first && value_antenna == '0;
  assign free_entries = (RING_W + 1)'(RING_ENTRIES) - used_r;
  assign region_ok = (RING_W + 1)'(pending_cfg_r.num_sc) <= free_entries && size_push_ready;
  assign head_next = (RING_W + 1)'(head_r) + (RING_W + 1)'(pending_cfg_r.num_sc);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      parity_r <= 1'b1;
      table_done_r <= '0;
      table_count_r <= '0;
    end else begin
      if (new_frame) begin
        parity_r <= !parity_r;
        table_done_r[!parity_r] <= 1'b0;
        table_count_r[!parity_r] <= '0;
      end
      if (table_write) begin
        table_count_r[new_frame?!parity_r : parity_r] <= table_index + 1'b1;
      end
      if (value_valid && value_last && value_antenna == '0) begin
        table_done_r[parity_r] <= 1'b1;
      end
      if (o_chan_frame.valid) begin
        table_done_r[report_frame_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (table_write) begin
      table_r[new_frame?!parity_r : parity_r][table_index] <= table_entry;
    end
    if (new_frame) begin
      frames_r[!parity_r].cfg  <= pending_cfg_r;
      frames_r[!parity_r].base <= head_r;
      frames_r[!parity_r].lost <= !region_ok;
    end
  end

  bnc_fifo #(
      .WIDTH(SC_W),
      .DEPTH(CHAN_FRAMES)
  ) u_sizes (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(new_frame && region_ok),
      .o_push_ready(size_push_ready),
      .i_push_data (pending_cfg_r.num_sc),
      .o_pop_valid (size_valid),
      .i_pop_ready (i_chan_release),
      .o_pop_data  (size_head),
      .o_count     (size_count)
  );

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      used_r <= '0;
      head_r <= '0;
    end else begin
      used_r <= used_r + ((new_frame && region_ok) ? (RING_W + 1)'(pending_cfg_r.num_sc) : '0) -
          ((i_chan_release && size_valid) ? (RING_W + 1)'(size_head) : '0);
      if (new_frame && region_ok) begin
        head_r <= (head_next >= (RING_W + 1)'(RING_ENTRIES)) ?
            RING_W'(head_next - (RING_W + 1)'(RING_ENTRIES)) : RING_W'(head_next);
      end
    end
  end

  for (genvar lane = 0; lane < CHEST_LANES; lane++) begin : g_lane
    bnc_chest_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk             (i_clk),
        .i_rst_n           (rst_n),
        .i_arrived         ({arrived_r[lane+2], arrived_r[lane]}),
        .i_antenna_done    ({antenna_done_r[lane+2], antenna_done_r[lane]}),
        .i_antenna_frame   ({antenna_frame_r[lane+2], antenna_frame_r[lane]}),
        .i_table           (table_r),
        .i_table_count     (table_count_r),
        .i_table_done      (table_done_r),
        .i_frames          (frames_r),
        .o_despread_read   (despread_read[lane]),
        .o_despread_select (despread_select[lane]),
        .o_despread_addr   (despread_addr[lane]),
        .i_despread_data   ({despread_rdata[lane+2], despread_rdata[lane]}),
        .o_end_read        (end_read[lane]),
        .o_end_select      (end_select[lane]),
        .o_end_addr        (end_read_addr[lane]),
        .i_end_data        ({end_rdata[lane+2], end_rdata[lane]}),
        .o_wr_valid        (o_chan_wr_valid[lane]),
        .o_wr_zero         (wr_zero[lane]),
        .o_wr_entry        (o_chan_wr_entry[lane]),
        .o_wr_antenna      (o_chan_wr_antenna[lane]),
        .o_wr_data         (o_chan_wr_data[lane]),
        .o_noise_valid     (noise_valid[lane]),
        .o_noise_frame     (noise_frame[lane]),
        .o_noise_slot      (noise_slot[lane]),
        .o_noise_energy    (noise_energy[lane]),
        .o_noise_weight    (noise_weight[lane]),
        .o_frame_done      (lane_done[lane]),
        .o_frame_done_frame(lane_done_frame[lane]),
        .o_busy            (lane_busy[lane]),
        .o_busy_frame      (lane_busy_frame[lane]),
        .o_busy_select     (lane_busy_select[lane])
    );
  end

  // noise pooled over the blocks of each frame
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      energy_r   <= '0;
      weight_r   <= '0;
      finished_r <= '0;
    end else begin
      for (int frame = 0; frame < 2; frame++) begin
        logic [ENERGY_W-1:0] energy;
        logic [NOISE_WEIGHT_W-1:0] weight;
        energy = energy_r[frame];
        weight = weight_r[frame];
        for (int lane = 0; lane < CHEST_LANES; lane++) begin
          if (noise_valid[lane] && noise_frame[lane] == 1'(frame)) begin
            energy = energy + noise_energy[lane];
            weight = weight + noise_weight[lane];
          end
          if (lane_done[lane] && lane_done_frame[lane] == 1'(frame)) begin
            finished_r[frame][lane] <= 1'b1;
          end
        end
        if (o_chan_frame.valid && report_frame_r == 1'(frame)) begin
          energy = '0;
          weight = '0;
          finished_r[frame] <= '0;
        end
        energy_r[frame] <= energy;
        weight_r[frame] <= weight;
      end
    end
  end

  // noise of each interval into the noise bank, zero for antenna 0's unallocated entries
  bnc_chest_interval_noise u_interval_noise (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_block_valid (noise_valid),
      .i_block_frame (noise_frame),
      .i_block_slot  (noise_slot),
      .i_block_energy(noise_energy),
      .i_block_weight(noise_weight),
      .i_table       (table_r),
      .i_frames      (frames_r),
      .i_open        (open_r),
      .i_zero_valid  (o_chan_wr_valid[0] && wr_zero[0] && o_chan_wr_antenna[0] == '0),
      .i_zero_entry  (o_chan_wr_entry[0]),
      .o_wr_valid    (noise_wr_valid),
      .o_wr_entry    (noise_wr_entry),
      .o_wr_data     (noise_wr_data),
      .i_clear       (frame_r.valid),
      .i_clear_frame (report_frame_r),
      .o_busy        (interval_busy)
  );

  // Noise bank writes leave from a register. The report waits for the pooled
  // division after the last of them, so the extra cycle never reaches it.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      o_noise_wr_valid <= 1'b0;
    end else begin
      o_noise_wr_valid <= noise_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (noise_wr_valid) begin
      o_noise_wr_entry <= noise_wr_entry;
      o_noise_wr_data  <= noise_wr_data;
    end
  end

  // reports in frame order, after both lanes, the noise bank and the pooled division
  assign divide_start = !dividing_r && !frame_r.valid && &finished_r[report_frame_r] &&
      !interval_busy[report_frame_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      report_frame_r <= 1'b0;
      dividing_r <= 1'b0;
      frame_r.valid <= 1'b0;
    end else begin
      frame_r.valid <= divide_valid;
      if (divide_start) begin
        dividing_r <= 1'b1;
      end else if (divide_valid) begin
        dividing_r <= 1'b0;
      end
      if (frame_r.valid) begin
        report_frame_r <= !report_frame_r;
      end
    end
  end

  bnc_chest_noise u_noise (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_start    (divide_start),
      .i_energy   (energy_r[report_frame_r]),
      .i_weight   (weight_r[report_frame_r]),
      .o_valid    (divide_valid),
      .o_noise_var(noise_var)
  );

  always_ff @(posedge i_clk) begin
    frame_r.cfg <= frames_r[report_frame_r].cfg;
    frame_r.base <= frames_r[report_frame_r].base;
    frame_r.lost <= frames_r[report_frame_r].lost;
    frame_r.noise_var <= noise_var;
  end

  assign o_chan_frame = frame_r;

  // frames started and not yet reported
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      outstanding_r <= '0;
      open_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + 2'(new_frame) - 2'(o_chan_frame.valid);
      if (o_chan_frame.valid) begin
        open_r[report_frame_r] <= 1'b0;
      end
      if (new_frame) begin
        open_r[!parity_r] <= 1'b1;
      end
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n) i_chan_release |-> size_valid);

  assert property (@(posedge i_clk) disable iff (!rst_n) used_r <= (RING_W + 1)'(RING_ENTRIES));

  assert property (@(posedge i_clk) disable iff (!rst_n) size_count <= FRAMES_W'(CHAN_FRAMES));

  // one report per started frame, at most two frames in the estimator
  assert property (@(posedge i_clk) disable iff (!rst_n) o_chan_frame.valid |-> outstanding_r != '0);

  assert property (@(posedge i_clk) disable iff (!rst_n) new_frame |-> outstanding_r < 2'd2);

  assert property (@(posedge i_clk) disable iff (!rst_n) new_frame |-> !open_r[!parity_r]);

  assert property (@(posedge i_clk) disable iff (!rst_n) o_chan_frame.valid |-> open_r[report_frame_r]);

  // a lane has issued every block of an antenna before the antenna's next pilot arrives
  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_pace_check
    assert property (@(posedge i_clk) disable iff (!rst_n)
        value_valid && value_first && value_antenna == ANT_W'(antenna) |->
        !(lane_busy[antenna%CHEST_LANES] && lane_busy_select[antenna%CHEST_LANES] == 1'(antenna / CHEST_LANES) &&
          lane_busy_frame[antenna%CHEST_LANES] == antenna_frame_r[antenna]));
  end

  // the end-value store keeps the slots of the interval table only
  assert property (@(posedge i_clk) disable iff (!rst_n) value_close |-> value_slot_ok);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_pilot_valid |-> i_pilot_last == (i_pilot_sc == i_pilot_cfg.num_sc - 1'b1));

endmodule
