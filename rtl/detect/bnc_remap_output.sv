module bnc_remap_output
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
  import bnc_remap_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_port_rst_n,
    input  job_alloc_t  [NUM_JOBS-1:0] i_jobs,
    input  cw_soft_t    [  NUM_CW-1:0] i_cw_soft,
    input  logic                       i_valid,
    input  remap_tag_t                 i_tag,
    input  soft_value_t                i_data,
    output logic                       o_credit,
    input  logic                       i_issue,
    output logic                       o_soft_wr_valid,
    output slot_t                      o_soft_wr_slot,
    output sc_t                        o_soft_wr_sc,
    output logic        [ LAYER_W-1:0] o_soft_wr_layer,
    output logic                       o_soft_wr_version,
    output soft_value_t                o_soft_wr_data,
    input  logic                       i_soft_wr_ready,
    output logic                       o_publish_valid,
    output publish_t                   o_publish
);

  localparam int FLIP_DELAY = 2;
  localparam int WRITE_GAP = 5;

  typedef struct packed {
    remap_tag_t  tag;
    soft_value_t data;
  } entry_t;

  typedef enum logic [1:0] {
    STATE_IDLE   = 2'd0,
    STATE_STREAM = 2'd1,
    STATE_FLIP   = 2'd2
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [CREDIT_W-1:0] credits_r;
  logic queue_valid;
  entry_t queue_head;
  logic queue_pop;
  logic head_valid_r;
  logic head_valid_nxt;
  entry_t head_r;
  logic pop;
  logic write;
  logic stop;
  logic stop_seen_r;
  logic stop_seen_nxt;
  logic stream_start;
  cw_t stop_cw;
  job_t stop_job;
  logic dropped_r;
  logic dropped_nxt;
  logic wrote_r;
  logic wrote_nxt;
  logic version_r;
  cw_t cw_r;
  job_t job_r;
  logic [1:0] since_write_r;
  logic [1:0] since_write_nxt;
  logic flip;
  logic flip_nxt;
  logic soft_wr_valid_r;
  logic publish_valid_r;
  logic publish_stop_r;
  logic [$clog2(OUT_DEPTH+1)-1:0] fifo_count;
  logic push_ready;

  bnc_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_valid),
      .o_push_ready(push_ready),
      .i_push_data ({i_tag, i_data}),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_head),
      .o_count     (fifo_count)
  );

  // a credit for every fifo entry, taken at issue and returned at pop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= CREDIT_W'(OUT_DEPTH);
    end else begin
      credits_r <= credits_r - CREDIT_W'(i_issue) + CREDIT_W'(queue_pop);
    end
  end

  // The stream is written and dropped from a register behind the fifo, so
  // that the fifo's read select stays off the soft-store write outputs. It
  // refills in the cycle its entry leaves, which keeps one write per cycle.
  assign queue_pop = queue_valid && (!head_valid_r || pop);
  assign head_valid_nxt = !head_valid_r || pop ? queue_valid : head_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else begin
      head_valid_r <= head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      head_r <= queue_head;
    end
  end

  assign o_credit = credits_r != '0;

  // Release and abort are registered before they are tested, so that no output depends on an
  // input. A write or flip therefore sees them as they stood one cycle earlier.
  assign stream_start = state_r == STATE_IDLE && head_valid_r;
  assign stop_cw = stream_start ? head_r.tag.cw : cw_r;
  assign stop_job = stream_start ? head_r.tag.job : job_r;

  assign stop_seen_nxt = i_jobs[stop_job].release_due || i_cw_soft[stop_cw].state == SOFT_ABORTED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_seen_r <= 1'b0;
    end else begin
      stop_seen_r <= stop_seen_nxt;
    end
  end

  assign stop = dropped_r || stop_seen_r;

  assign write = state_r == STATE_STREAM && head_valid_r && !stop && i_soft_wr_ready;
  assign pop = state_r == STATE_STREAM && head_valid_r && (stop || i_soft_wr_ready);

  assign o_soft_wr_slot = head_r.tag.slot;
  assign o_soft_wr_sc = head_r.tag.sc;
  assign o_soft_wr_layer = head_r.tag.layer;
  assign o_soft_wr_version = version_r;
  assign o_soft_wr_data = head_r.data;

  // the flip comes FLIP_DELAY cycles after the last accepted write
  assign flip = state_r == STATE_FLIP && (stop || !wrote_r || since_write_r == 2'(FLIP_DELAY - 1));

  always_comb begin
    state_nxt = state_r;
    dropped_nxt = dropped_r;
    wrote_nxt = wrote_r;
    since_write_nxt = since_write_r;
    if (write) begin
      since_write_nxt = '0;
    end else if (since_write_r != '1) begin
      since_write_nxt = since_write_r + 1'b1;
    end
    case (state_r)
      STATE_IDLE: begin
        if (head_valid_r) begin
          state_nxt   = STATE_STREAM;
          dropped_nxt = 1'b0;
          wrote_nxt   = 1'b0;
        end
      end
      STATE_STREAM: begin
        if (pop && stop) begin
          dropped_nxt = 1'b1;
        end
        if (write) begin
          wrote_nxt = 1'b1;
        end
        if (pop && head_r.tag.last) begin
          state_nxt = STATE_FLIP;
        end
      end
      STATE_FLIP: begin
        if (flip) begin
          state_nxt = STATE_IDLE;
        end
      end
      default: state_nxt = STATE_IDLE;
    endcase
  end

  assign flip_nxt = state_nxt == STATE_FLIP &&
      (dropped_nxt || stop_seen_nxt || !wrote_nxt || since_write_nxt == 2'(FLIP_DELAY - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      dropped_r <= 1'b0;
      wrote_r <= 1'b0;
      since_write_r <= '0;
    end else begin
      state_r <= state_nxt;
      dropped_r <= dropped_nxt;
      wrote_r <= wrote_nxt;
      since_write_r <= since_write_nxt;
    end
  end

  // The port handshakes and the flipped bit are registers of their own, formed a cycle ahead,
  // because the state registers also drive the queue and the lookups of release and abort.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_wr_valid_r <= 1'b0;
      publish_valid_r <= 1'b0;
      publish_stop_r  <= 1'b0;
    end else begin
      soft_wr_valid_r <= state_nxt == STATE_STREAM && head_valid_nxt &&
          !(dropped_nxt || stop_seen_nxt);
      publish_valid_r <= flip_nxt;
      publish_stop_r <= dropped_nxt || stop_seen_nxt;
    end
  end

  assign o_soft_wr_valid = i_port_rst_n && soft_wr_valid_r;

  // the unpublished version is taken when the stream's first entry arrives
  always_ff @(posedge i_clk) begin
    if (stream_start) begin
      cw_r <= head_r.tag.cw;
      job_r <= head_r.tag.job;
      version_r <= !i_cw_soft[head_r.tag.cw].version;
    end
  end

  assign o_publish_valid = i_port_rst_n && publish_valid_r;
  assign o_publish = '{cw: cw_r, job: job_r, version: version_r, flipped: !publish_stop_r};

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      soft_wr_valid_r == (state_r == STATE_STREAM && head_valid_r && !stop));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) publish_valid_r == flip);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) publish_stop_r == stop);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_IDLE && head_valid_r |-> head_r.tag.first);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_STREAM && head_valid_r |->
      head_r.tag.cw == cw_r && head_r.tag.job == job_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> push_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r && !pop |=> head_valid_r && $stable(head_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> credits_r != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credits_r) + 32'(fifo_count) <= OUT_DEPTH);

  // a write to a codeword's older version comes at least WRITE_GAP cycles
  // after its flip, so that no read in flight can see it
  typedef struct packed {
    logic valid;
    cw_t  cw;
    logic version;
  } flip_record_t;

  flip_record_t [WRITE_GAP-2:0] flips_r;
  flip_record_t [WRITE_GAP-1:0] flips_now;
  logic write_gap_short;

  assign flips_now = {
    flips_r, flip_record_t'{valid: flip && !stop, cw: cw_r, version: version_r}
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flips_r <= '0;
    end else begin
      flips_r <= flips_now[WRITE_GAP-2:0];
    end
  end

  always_comb begin
    write_gap_short = 1'b0;
    for (int age = 0; age < WRITE_GAP; age++) begin
      if (write && flips_now[age].valid && flips_now[age].cw == head_r.tag.cw &&
          flips_now[age].version != version_r) begin
        write_gap_short = 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_gap_short)
  else
    $error(
        "soft-store write to the older version of codeword %0d within %0d cycles of its flip",
        head_r.tag.cw,
        WRITE_GAP
    );

endmodule
