module bnc_remapper
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
  import bnc_remap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input job_alloc_t [NUM_JOBS-1:0] i_jobs,
    input code_write_t i_code_write,
    input logic [LLR_LANES-1:0] i_cw_start_valid,
    input cw_start_wr_t [LLR_LANES-1:0] i_cw_start,
    input logic [NUM_ENGINES-1:0] i_extrinsic_valid,
    output logic [NUM_ENGINES-1:0] o_extrinsic_ready,
    input extrinsic_beat_t [NUM_ENGINES-1:0] i_extrinsic,
    input cw_soft_t [NUM_CW-1:0] i_cw_soft,
    output logic o_soft_wr_valid,
    output slot_t o_soft_wr_slot,
    output sc_t o_soft_wr_sc,
    output logic [LAYER_W-1:0] o_soft_wr_layer,
    output logic o_soft_wr_version,
    output soft_value_t o_soft_wr_data,
    input logic i_soft_wr_ready,
    output logic o_publish_valid,
    output publish_t o_publish
);

  localparam logic FIRST_ENGINE = 1'b1;

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  // The handshake outputs are gated by a reset copy of their own, so that they do not wait
  // for the unit's reset tree.
  logic port_rst_n;

  bnc_reset_stage u_port_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (port_rst_n)
  );

  remap_code_t [NUM_CODES-1:0] codes;

  // intake
  logic engine_r;
  logic engine_nxt;
  logic intake_open_r;
  logic intake_open_nxt;
  logic intake_stream_r;
  logic [BUFFER_W:0] claimed_r;
  logic [BUFFER_W:0] claimed_nxt;
  logic intake_valid;
  logic intake_ready;
  logic intake_take;
  logic intake_first;
  logic skid_full_nxt;
  logic [NUM_ENGINES-1:0] extrinsic_ready_r;
  logic [NUM_ENGINES-1:0] extrinsic_ready_nxt;
  logic held_valid;
  extrinsic_beat_t held;
  logic in_stream_r;
  logic [BUFFER_W-1:0] fill_r;
  logic [BUFFERS-1:0] busy_r;
  logic [BUFFERS-1:0] filled_r;
  cw_t [BUFFERS-1:0] buffer_cw_r;
  job_t [BUFFERS-1:0] buffer_job_r;
  extrinsic_beat_t beat;
  logic beat_valid;
  logic beat_take;
  logic stream_open;

  // setup and walk
  logic [BUFFER_W-1:0] setup_r;
  logic setup_start;
  logic setup_busy_r;
  logic start_read;
  cw_t start_read_cw;
  cw_start_t start_record;
  logic stream_valid;
  logic stream_ready;
  remap_stream_t stream;
  logic fetch;
  logic [ROW_W-1:0] fetch_row;
  logic [ROW_BITS-1:0] row_data;
  logic buffer_done;
  logic [BUFFER_W-1:0] buffer_done_id;
  logic credit;
  logic walk_valid;
  logic [3:0] walk_bits;
  extrinsic_t [QM_MAX-1:0] walk_extrinsic;
  remap_tag_t walk_tag;
  logic soft_valid;
  remap_tag_t soft_tag;
  soft_value_t soft_data;

  bnc_remap_codes u_codes (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_code_write(i_code_write),
      .o_codes     (codes)
  );

  bnc_remap_starts u_starts (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(i_cw_start_valid),
      .i_wr      (i_cw_start),
      .i_rd      (start_read),
      .i_rd_cw   (start_read_cw),
      .o_rd_data (start_record)
  );

  // One stream at a time, and the ready goes to one engine only. A stream claims a buffer with
  // its first beat, before the beat reaches it.
  assign intake_valid = intake_open_r && i_extrinsic_valid[engine_r];
  assign intake_take = intake_valid && intake_ready;
  assign intake_first = intake_take && !intake_stream_r;

  // engines in turn, the other engine first after a stream, and buffer claims
  always_comb begin
    engine_nxt = engine_r;
    if (intake_take && i_extrinsic[engine_r].last) begin
      engine_nxt = !engine_r;
    end else if (!intake_stream_r && !intake_take && !i_extrinsic_valid[engine_r] &&
                 i_extrinsic_valid[!engine_r]) begin
      engine_nxt = !engine_r;
    end
    claimed_nxt = claimed_r + (BUFFER_W + 1)'(intake_first) - (BUFFER_W + 1)'(buffer_done);
    intake_open_nxt = (intake_stream_r && !(intake_take && i_extrinsic[engine_r].last)) ||
        (intake_first && !i_extrinsic[engine_r].last) || claimed_nxt < (BUFFER_W + 1)'(BUFFERS);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      engine_r <= FIRST_ENGINE;
      intake_open_r <= 1'b1;
      intake_stream_r <= 1'b0;
      claimed_r <= '0;
    end else begin
      engine_r <= engine_nxt;
      intake_open_r <= intake_open_nxt;
      claimed_r <= claimed_nxt;
      if (intake_take) begin
        intake_stream_r <= !i_extrinsic[engine_r].last;
      end
    end
  end

  // The ready is formed a cycle ahead from the next engine, the next intake state and the next
  // fill of the skid register, which follows the rule of bnc_skid.
  assign skid_full_nxt = held_valid && !beat_take && (intake_take || !intake_ready);

  always_comb begin
    extrinsic_ready_nxt = '0;
    extrinsic_ready_nxt[engine_nxt] = intake_open_nxt && !skid_full_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      extrinsic_ready_r <= '0;
      extrinsic_ready_r[FIRST_ENGINE] <= 1'b1;
    end else begin
      extrinsic_ready_r <= extrinsic_ready_nxt;
    end
  end

  assign o_extrinsic_ready = extrinsic_ready_r & {NUM_ENGINES{port_rst_n}};

  bnc_skid #(
      .WIDTH($bits(extrinsic_beat_t))
  ) u_intake (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(intake_valid),
      .o_ready(intake_ready),
      .i_data (i_extrinsic[engine_r]),
      .o_valid(held_valid),
      .i_ready(beat_take),
      .o_data (held)
  );

  assign stream_open = !in_stream_r && held_valid && !busy_r[fill_r];
  assign beat = held;
  assign beat_valid = in_stream_r ? held_valid : stream_open;

  // the walker's fetch has the buffer RAM first
  assign beat_take = beat_valid && !fetch;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_stream_r <= 1'b0;
      fill_r <= '0;
      busy_r <= '0;
      filled_r <= '0;
    end else begin
      if (beat_take && !in_stream_r) begin
        busy_r[fill_r] <= 1'b1;
      end
      if (beat_take) begin
        in_stream_r <= !beat.last;
        if (beat.last) begin
          filled_r[fill_r] <= 1'b1;
          fill_r <= fill_r + 1'b1;
        end
      end
      if (buffer_done) begin
        busy_r[buffer_done_id]   <= 1'b0;
        filled_r[buffer_done_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take && !in_stream_r) begin
      buffer_cw_r[fill_r]  <= beat.cw;
      buffer_job_r[fill_r] <= beat.job;
    end
  end

  bnc_ram_1p #(
      .DEPTH  (ROWS),
      .WIDTH  (ROW_BITS),
      .OUT_REG(1'b0)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_en   (fetch || beat_take),
      .i_we   (!fetch),
      .i_addr (fetch ? fetch_row : ROW_W'(fill_r) * ROW_W'(BG_COLS_MAX) + ROW_W'(beat.column)),
      .i_wdata(beat.extrinsic),
      .o_rdata(row_data)
  );

  // buffers are set up and walked in the order they were filled
  assign setup_start = !setup_busy_r && filled_r[setup_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      setup_r <= '0;
      setup_busy_r <= 1'b0;
    end else begin
      if (setup_start) begin
        setup_busy_r <= 1'b1;
      end else if (stream_valid && stream_ready) begin
        setup_busy_r <= 1'b0;
        setup_r <= setup_r + 1'b1;
      end
    end
  end

  bnc_remap_setup u_setup (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_jobs         (i_jobs),
      .i_codes        (codes),
      .i_start_valid  (setup_start),
      .i_start_buffer (setup_r),
      .i_start_cw     (buffer_cw_r[setup_r]),
      .i_start_job    (buffer_job_r[setup_r]),
      .o_start_read   (start_read),
      .o_start_read_cw(start_read_cw),
      .i_start_record (start_record),
      .o_stream_valid (stream_valid),
      .i_stream_ready (stream_ready),
      .o_stream       (stream)
  );

  bnc_remap_walk u_walk (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_stream_valid  (stream_valid),
      .o_stream_ready  (stream_ready),
      .i_stream        (stream),
      .o_fetch         (fetch),
      .o_fetch_row     (fetch_row),
      .i_fetch_data    (row_data),
      .o_buffer_done   (buffer_done),
      .o_buffer_done_id(buffer_done_id),
      .i_credit        (credit),
      .o_valid         (walk_valid),
      .o_bits          (walk_bits),
      .o_extrinsic     (walk_extrinsic),
      .o_tag           (walk_tag)
  );

  bnc_remap_soft u_soft (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_valid    (walk_valid),
      .i_bits     (walk_bits),
      .i_extrinsic(walk_extrinsic),
      .i_tag      (walk_tag),
      .o_valid    (soft_valid),
      .o_tag      (soft_tag),
      .o_data     (soft_data)
  );

  bnc_remap_output u_output (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_port_rst_n     (port_rst_n),
      .i_jobs           (i_jobs),
      .i_cw_soft        (i_cw_soft),
      .i_valid          (soft_valid),
      .i_tag            (soft_tag),
      .i_data           (soft_data),
      .o_credit         (credit),
      .i_issue          (walk_valid),
      .o_soft_wr_valid  (o_soft_wr_valid),
      .o_soft_wr_slot   (o_soft_wr_slot),
      .o_soft_wr_sc     (o_soft_wr_sc),
      .o_soft_wr_layer  (o_soft_wr_layer),
      .o_soft_wr_version(o_soft_wr_version),
      .o_soft_wr_data   (o_soft_wr_data),
      .i_soft_wr_ready  (i_soft_wr_ready),
      .o_publish_valid  (o_publish_valid),
      .o_publish        (o_publish)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n)
      beat_take && !in_stream_r |-> beat.column == '0);

  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(o_extrinsic_ready));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_extrinsic_ready == (NUM_ENGINES'(intake_open_r && intake_ready) << engine_r));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      held_valid && !in_stream_r |-> !busy_r[fill_r]);

  assert property (@(posedge i_clk) disable iff (!rst_n) claimed_r <= (BUFFER_W + 1)'(BUFFERS));

endmodule
