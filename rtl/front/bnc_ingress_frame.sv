module bnc_ingress_frame
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_enable,
    input  logic         [ NUM_ANT-1:0]        i_ant_tvalid,
    input  logic         [ NUM_ANT-1:0][ 31:0] i_ant_tdata,
    input  logic         [ NUM_ANT-1:0]        i_ant_tuser,
    output logic         [ NUM_ANT-1:0]        o_ant_tready,
    input  logic                               i_armed_valid,
    input  frame_cfg_t                         i_armed_cfg,
    input  logic                               i_start_room,
    output logic                               o_armed_take,
    input  word_addr_t   [ NUM_ANT-1:0]        i_read_word,
    output logic         [ NUM_ANT-1:0]        o_write_valid,
    output word_addr_t   [ NUM_ANT-1:0]        o_write_addr,
    output logic         [ NUM_ANT-1:0][127:0] o_write_data,
    input  logic         [ NUM_ANT-1:0]        i_write_done,
    output logic                               o_desc_valid,
    input  logic                               i_desc_ready,
    output symbol_desc_t                       o_desc,
    output logic                               o_cut,
    output frame_cfg_t                         o_cut_cfg,
    output logic         [SYMBOL_W-1:0]        o_cut_symbols,
    output logic                               o_start,
    output logic                               o_start_drop,
    output logic                               o_start_refused,
    output frame_cfg_t                         o_start_cfg
);

  localparam int JOIN_CYCLES = 16;
  localparam int SINCE_W = 5;
  localparam int DROPS_MAX = 65535;

  logic active_r;
  logic enable_r;
  logic armed_take_r;
  frame_cfg_t cfg_r;
  logic [SINCE_W-1:0] since_r;
  logic [SYMBOL_W-1:0] pushed_r;
  word_addr_t next_base_r;

  logic [NUM_ANT-1:0] tuser_seen;
  logic start_now;
  logic take;
  logic refuse;
  logic push_ready;
  logic push;
  logic queue_full_cut;
  logic [SYMBOL_W-1:0] pushed_after;
  word_addr_t next_base_after;
  logic [9:0] antenna_cp_len;
  logic [SYMBOL_W-1:0] antenna_symbols;
  logic [11:0] antenna_points;
  logic [9:0] symbol_words;
  logic [NUM_ANT-1:0][SYMBOL_W:0] completed;
  logic [NUM_ANT-1:0][1:0][15:0] drops;
  logic [NUM_ANT-1:0] completed_next;
  logic [17:0] drop_sum;
  logic window_open;
  logic window_end;
  logic open;
  logic close;

  // frame start: a TUSER sample outside the join window of the previous start
  assign tuser_seen = i_ant_tvalid & i_ant_tuser;
  assign window_open = since_r != '0 && since_r < SINCE_W'(JOIN_CYCLES);
  assign window_end = since_r == SINCE_W'(JOIN_CYCLES);
  assign start_now = i_enable && (|tuser_seen) && (since_r == '0 || since_r >= SINCE_W'(JOIN_CYCLES));
  assign take = start_now && i_armed_valid && i_start_room;
  assign refuse = start_now && i_armed_valid && !i_start_room;

  // queueing: a symbol is complete when every antenna has stored it
  assign symbol_words = 10'(fft_points(cfg_r.fft_size) >> 2);

  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_completed
    assign completed_next[antenna] = completed[antenna] > (SYMBOL_W + 1)'(pushed_r);
  end

  assign push_ready = active_r && (&completed_next);
  assign push = push_ready && i_desc_ready;
  assign queue_full_cut = push_ready && !i_desc_ready;
  assign pushed_after = pushed_r + SYMBOL_W'(push);
  assign next_base_after = next_base_r + (push ? word_addr_t'(symbol_words) : '0);

  always_comb begin
    drop_sum = '0;
    for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
      drop_sum = drop_sum + 18'(drops[antenna][pushed_r[0]]);
    end
  end

  assign o_desc_valid = push_ready;
  assign o_desc.cfg = cfg_r;
  assign o_desc.symbol = pushed_r;
  assign o_desc.base = next_base_r;
  assign o_desc.overflow_count = (drop_sum > 18'(DROPS_MAX)) ? 16'(DROPS_MAX) : drop_sum[15:0];
  assign o_desc.last = pushed_r == cfg_r.num_symbols;

  // antenna commands
  assign open = take;
  assign close = (start_now && !take) || (queue_full_cut && !start_now);
  // The antennas see the running configuration, also in the cycle that opens
  // a frame: that cycle only takes sample 0, which is in the cyclic prefix.
  assign antenna_cp_len = cfg_r.cp_len;
  assign antenna_symbols = cfg_r.num_symbols;
  assign antenna_points = fft_points(cfg_r.fft_size);

  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_antenna
    bnc_ingress_antenna #(
        .WORD_ADDR_W (WORD_ADDR_W),
        .BUFFER_WORDS(BUFFER_WORDS)
    ) u_antenna (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_enable     (enable_r),
        .i_valid      (i_ant_tvalid[antenna]),
        .i_user       (i_ant_tuser[antenna]),
        .i_data       (i_ant_tdata[antenna]),
        .i_open       (open),
        .i_close      (close),
        .i_window_end (window_end),
        .i_window_open(window_open),
        .i_cp_len     (antenna_cp_len),
        .i_points     (antenna_points),
        .i_num_symbols(antenna_symbols),
        .i_frame_base (next_base_after),
        .i_read_word  (i_read_word[antenna]),
        .i_take_drops (push),
        .i_take_parity(pushed_r[0]),
        .i_write_done (i_write_done[antenna]),
        .o_ready      (o_ant_tready[antenna]),
        .o_completed  (completed[antenna]),
        .o_drops      (drops[antenna]),
        .o_write_valid(o_write_valid[antenna]),
        .o_write_addr (o_write_addr[antenna]),
        .o_write_data (o_write_data[antenna])
    );
  end

  // frame state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      since_r <= '0;
      pushed_r <= '0;
      next_base_r <= '0;
    end else begin
      if (start_now) begin
        since_r <= SINCE_W'(1);
      end else if (since_r != '0 && since_r <= SINCE_W'(JOIN_CYCLES)) begin
        since_r <= since_r + 1'b1;
      end
      next_base_r <= next_base_after;
      if (start_now) begin
        active_r <= take;
        pushed_r <= '0;
      end else if (queue_full_cut) begin
        active_r <= 1'b0;
      end else if (push) begin
        pushed_r <= pushed_after;
        if (pushed_r == cfg_r.num_symbols) begin
          active_r <= 1'b0;
        end
      end
    end
  end

  // The antennas read the running configuration from reset on, in o_ant_tready
  // and in the cycle that opens the first frame, so it is reset to be known.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (take) begin
      cfg_r <= i_armed_cfg;
    end
  end

  // The ready outputs follow i_enable, and the take reaches the host, one
  // cycle late so that no input of the unit drives its outputs. A refused frame
  // still uses up the armed configuration, so that the next frame is never
  // bound to the refused frame's identifier and jobs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      armed_take_r <= 1'b0;
    end else begin
      enable_r <= i_enable;
      armed_take_r <= take || refuse;
    end
  end

  // events
  assign o_armed_take = armed_take_r;
  assign o_cut = (start_now && active_r) || queue_full_cut;
  assign o_cut_cfg = cfg_r;
  assign o_cut_symbols = pushed_after;
  assign o_start = start_now;
  assign o_start_drop = !i_armed_valid;
  assign o_start_refused = i_armed_valid && !i_start_room;
  assign o_start_cfg = i_armed_cfg;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> pushed_r <= cfg_r.num_symbols);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_valid && !i_desc_ready |-> o_cut);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_armed_take |-> $past(i_armed_valid));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_armed_take |-> !start_now);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) refuse |=> !active_r);

endmodule
