module bnc_host_frame
  import bnc_pkg::*;
  import bnc_control_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_block_rst_n,
    input  logic         [              3:0]       i_cfg_write,
    input  logic                                   i_commit,
    input  logic         [             31:0]       i_wdata,
    input  logic                                   i_frame_busy,
    input  logic                                   i_armed_take,
    input  frame_event_t                           i_event,
    input  chan_frame_t                            i_chan_frame,
    output logic         [              3:0][31:0] o_cfg_words,
    output frame_id_t                              o_pending_id,
    output logic                                   o_armed_valid,
    output logic                                   o_armed_port,
    output frame_cfg_t                             o_armed_cfg,
    output logic                                   o_armed_change,
    output logic                                   o_started,
    output frame_id_t                              o_current,
    output logic         [             31:0]       o_frame_drops,
    output logic         [             31:0]       o_frame_refusals,
    output logic         [    FRAME_IDS-1:0]       o_refused,
    output logic         [             31:0]       o_overflows,
    output logic                                   o_noise_valid,
    output frame_id_t                              o_noise_frame_id,
    output logic         [NOISE_COUNT_W-1:0]       o_noise_count,
    output logic         [  NOISE_VAR_W-1:0]       o_noise_var,
    output logic                                   o_frame_start,
    output logic                                   o_frame_end,
    output logic         [     ERR_BITS-1:0]       o_error
);

  localparam logic [31:0] CFG0_MASK = 32'h03FF_03FF;
  localparam logic [31:0] CFG1_MASK = 32'h0707_FF0F;
  localparam logic [31:0] CFG2_MASK = 32'h07FF_07FF;
  localparam logic [31:0] CFG3_MASK = 32'h0000_03FF;
  localparam logic [3:0][31:0] CFG_MASKS = {CFG3_MASK, CFG2_MASK, CFG1_MASK, CFG0_MASK};

  logic [3:0][31:0] cfg_words_r;
  frame_cfg_t pending;
  logic pending_ok;
  logic [SC_W:0] points;
  logic commit_accept;
  logic commit_refuse;
  logic commit_last_r;
  logic take;
  logic armed_valid_r;
  logic armed_port_r;
  frame_cfg_t armed_cfg_r;
  logic started_r;
  frame_id_t current_r;
  logic [31:0] frame_drops_r;
  logic [31:0] frame_refusals_r;
  logic [FRAME_IDS-1:0] refused_r;
  logic [31:0] overflows_r;
  logic [32:0] overflows_sum;
  logic event_start;
  logic event_end;
  logic event_cut;
  logic event_drop;
  logic event_refused;
  logic event_symbol;
  logic noise_report;
  logic noise_valid_r;
  frame_id_t noise_frame_id_r;
  logic [NOISE_COUNT_W-1:0] noise_count_r;
  logic [NOISE_VAR_W-1:0] noise_var_r;

  // pending registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_words_r <= '0;
    end else begin
      for (int word = 0; word < 4; word++) begin
        if (i_cfg_write[word]) begin
          cfg_words_r[word] <= i_wdata & CFG_MASKS[word];
        end
      end
    end
  end

  always_comb begin
    pending = '0;
    pending.frame_id = cfg_words_r[0][7:0];
    pending.fft_size = fft_size_e'(cfg_words_r[0][9:8]);
    pending.cp_len = cfg_words_r[0][25:16];
    pending.num_symbols = cfg_words_r[1][3:0];
    pending.num_sc = cfg_words_r[1][18:8];
    pending.num_layers = cfg_words_r[1][26:24];
    pending.zc_length = cfg_words_r[2][10:0];
    pending.zc_root = cfg_words_r[2][26:16];
    pending.tap_window = cfg_words_r[3][9:0];
  end

  // commit checks
  assign points = fft_points(pending.fft_size);

  always_comb begin
    pending_ok = 1'b1;
    if (cfg_words_r[0][9:8] == 2'd3) begin
      pending_ok = 1'b0;
    end
    if ({2'b0, pending.cp_len} < (points >> 5) || {2'b0, pending.cp_len} > (points >> 2)) begin
      pending_ok = 1'b0;
    end
    if (pending.num_symbols == '0 || pending.num_symbols > SYMBOLS_MAX[SYMBOL_W-1:0]) begin
      pending_ok = 1'b0;
    end
    if (pending.num_sc[5:0] != '0 || pending.num_sc == '0 || pending.num_sc > SC_W'(SC_MAX)) begin
      pending_ok = 1'b0;
    end
    if ({1'b0, pending.num_sc} > points - (points >> 3)) begin
      pending_ok = 1'b0;
    end
    if (pending.num_layers == '0 || pending.num_layers > 3'(NUM_LAYERS)) begin
      pending_ok = 1'b0;
    end
    if (pending.zc_length < SC_W'(2) || pending.zc_root == '0 ||
        pending.zc_root >= pending.zc_length) begin
      pending_ok = 1'b0;
    end
    // every estimator block keeps noise taps beside its windows up to 7N/32
    if (pending.tap_window == '0 ||
        {2'b0, pending.tap_window} > ((points >> 3) + (points >> 4) + (points >> 5))) begin
      pending_ok = 1'b0;
    end
  end

  // A commit is refused while jobs bound to its frame identifier are still
  // held, because they were validated against an earlier arming of it.
  assign commit_refuse = i_commit && pending_ok && i_frame_busy;
  assign commit_accept = i_commit && pending_ok && !commit_refuse;

  // The ingress registers its take, so the take arrives one cycle after the
  // frame start. One that follows an accepted commit belongs to the replaced
  // configuration and leaves the committed one armed.
  assign take = i_armed_take && !commit_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_last_r <= 1'b0;
    end else begin
      commit_last_r <= commit_accept;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_valid_r <= 1'b0;
      armed_cfg_r   <= '0;
    end else if (commit_accept) begin
      armed_valid_r <= 1'b1;
      armed_cfg_r   <= pending;
    end else if (take) begin
      armed_valid_r <= 1'b0;
    end
  end

  // The armed flag's copy for the unit's output is kept apart from the one that
  // the job checks and the registers read. It also takes the block's reset
  // input, so that it drops with the unit's reset without a gate at the port.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_port_r <= 1'b0;
    end else begin
      armed_port_r <= i_block_rst_n && (commit_accept || (armed_port_r && !take));
    end
  end

  // frame events
  assign event_start = i_event.valid && i_event.kind == EVENT_FRAME_START;
  assign event_end = i_event.valid && i_event.kind == EVENT_FRAME_END;
  assign event_cut = i_event.valid && i_event.kind == EVENT_FRAME_CUT;
  assign event_drop = i_event.valid && i_event.kind == EVENT_FRAME_DROP;
  assign event_refused = i_event.valid && i_event.kind == EVENT_FRAME_REFUSED;
  assign event_symbol = i_event.valid &&
      (i_event.kind == EVENT_PILOT_DONE || i_event.kind == EVENT_SYMBOL_DONE);
  assign overflows_sum = {1'b0, overflows_r} + 33'(i_event.overflow_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      current_r <= '0;
      frame_drops_r <= '0;
      frame_refusals_r <= '0;
      overflows_r <= '0;
    end else begin
      // a refused frame counts as started for the binding of its jobs
      if (event_start || event_refused) begin
        started_r <= 1'b1;
        current_r <= i_event.cfg.frame_id;
      end
      if (event_drop && frame_drops_r != '1) begin
        frame_drops_r <= frame_drops_r + 1'b1;
      end
      if (event_refused && frame_refusals_r != '1) begin
        frame_refusals_r <= frame_refusals_r + 1'b1;
      end
      if (event_symbol) begin
        overflows_r <= overflows_sum[32] ? '1 : overflows_sum[31:0];
      end
    end
  end

  // A refused identifier stays marked until it is committed or started again,
  // so that its jobs still in the queue complete with an input error.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= '0;
    end else begin
      if (event_refused) begin
        refused_r[i_event.cfg.frame_id] <= 1'b1;
      end
      if (event_start) begin
        refused_r[i_event.cfg.frame_id] <= 1'b0;
      end
      if (commit_accept) begin
        refused_r[pending.frame_id] <= 1'b0;
      end
    end
  end

  // pooled noise variance of the last frame whose estimate was stored
  assign noise_report = i_chan_frame.valid && !i_chan_frame.lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_valid_r <= 1'b0;
      noise_frame_id_r <= '0;
      noise_count_r <= '0;
      noise_var_r <= '0;
    end else if (noise_report) begin
      noise_valid_r <= 1'b1;
      noise_frame_id_r <= i_chan_frame.cfg.frame_id;
      noise_count_r <= noise_count_r + 1'b1;
      noise_var_r <= i_chan_frame.noise_var;
    end
  end

  always_comb begin
    o_error = '0;
    o_error[ERR_COMMIT_INVALID] = i_commit && !pending_ok;
    o_error[ERR_COMMIT_REFUSED] = commit_refuse;
    o_error[ERR_FRAME_DROP] = event_drop;
    o_error[ERR_FRAME_CUT] = event_cut;
    o_error[ERR_OVERFLOW] = event_symbol && i_event.overflow_count != '0;
    o_error[ERR_CHANNEL_LOST] = i_chan_frame.valid && i_chan_frame.lost;
    o_error[ERR_FRAME_REFUSED] = event_refused;
  end

  logic unused_inputs;

  assign unused_inputs = ^{i_event.symbol, i_event.slot, i_event.overflow, i_event.cfg,
                           i_chan_frame.cfg, i_chan_frame.base};
  assign o_cfg_words = cfg_words_r;
  assign o_pending_id = pending.frame_id;
  assign o_armed_valid = armed_valid_r;
  assign o_armed_port = armed_port_r;
  assign o_armed_cfg = armed_cfg_r;
  assign o_armed_change = commit_accept || (take && armed_valid_r);
  assign o_started = started_r;
  assign o_current = current_r;
  assign o_frame_drops = frame_drops_r;
  assign o_frame_refusals = frame_refusals_r;
  assign o_refused = refused_r;
  assign o_overflows = overflows_r;
  assign o_noise_valid = noise_valid_r;
  assign o_noise_frame_id = noise_frame_id_r;
  assign o_noise_count = noise_count_r;
  assign o_noise_var = noise_var_r;
  assign o_frame_start = event_start || event_refused;
  assign o_frame_end = event_end || event_cut;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_armed_take |-> armed_valid_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_accept |=> armed_valid_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit_accept && commit_refuse));

  assert property (@(posedge i_clk) armed_port_r == (armed_valid_r && i_rst_n));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      noise_report |=> noise_valid_r && noise_count_r == $past(
      noise_count_r
  ) + 1'b1);

endmodule
