module bnc_ingress_antenna
  import bnc_pkg::*;
#(
    parameter int WORD_ADDR_W  = 14,
    parameter int BUFFER_WORDS = 1024
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    input  logic                         i_valid,
    input  logic                         i_user,
    input  logic [           31:0]       i_data,
    input  logic                         i_open,
    input  logic                         i_close,
    input  logic                         i_window_end,
    input  logic                         i_window_open,
    input  logic [            9:0]       i_cp_len,
    input  logic [           11:0]       i_points,
    input  logic [   SYMBOL_W-1:0]       i_num_symbols,
    input  logic [WORD_ADDR_W-1:0]       i_frame_base,
    input  logic [WORD_ADDR_W-1:0]       i_read_word,
    input  logic                         i_take_drops,
    input  logic                         i_take_parity,
    input  logic                         i_write_done,
    output logic                         o_ready,
    output logic [     SYMBOL_W:0]       o_completed,
    output logic [            1:0][15:0] o_drops,
    output logic                         o_write_valid,
    output logic [WORD_ADDR_W-1:0]       o_write_addr,
    output logic [          127:0]       o_write_data
);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_WAIT,
    STATE_RUN
  } state_e;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  state_e state_r;
  state_e state_nxt;
  logic [11:0] position_r;
  logic [11:0] position_nxt;
  logic [11:0] position;
  logic [SYMBOL_W-1:0] symbol_r;
  logic [SYMBOL_W-1:0] symbol_nxt;
  logic [SYMBOL_W:0] completed_r;
  logic [SYMBOL_W:0] completed_nxt;
  word_addr_t symbol_base_r;
  word_addr_t symbol_base_nxt;
  logic [1:0][15:0] drops_r;
  logic [1:0][15:0] drops_nxt;
  logic [2:0][31:0] gather_r;
  logic pending_r;
  word_addr_t pending_addr_r;
  logic [127:0] pending_data_r;

  logic take;
  logic starting;
  logic running;
  logic [11:0] body;
  logic [9:0] ready_body;
  logic in_body;
  word_addr_t word;
  word_addr_t ready_word;
  logic room;
  logic symbol_end;
  logic word_end;

  // A sample is taken in its arrival cycle, so the drop decision and o_ready
  // agree. o_ready comes from registers only: the first sample of a frame is
  // a cyclic-prefix sample, so it never needs the position it starts.
  assign word = symbol_base_r + word_addr_t'(body[11:2]);
  assign ready_word = (position_r >= 12'(i_cp_len)) ? symbol_base_r + word_addr_t'(ready_body) :
      symbol_base_r;
  assign ready_body = 10'((position_r - 12'(i_cp_len)) >> 2);
  assign room = (ready_word - i_read_word) < word_addr_t'(BUFFER_WORDS);
  assign o_ready = i_rst_n && i_enable && room;

  // alignment: own TUSER inside the window, or the first sample after it
  assign starting = i_valid && i_user && (i_open || (state_r == STATE_WAIT && i_window_open));
  assign running = state_r == STATE_RUN && !i_open && !i_close;
  assign take = i_valid && (running || starting);
  assign position = starting ? '0 : position_r;
  assign body = position - 12'(i_cp_len);
  // sample 0 is in the cyclic prefix, also while the reset configuration shows none
  assign in_body = !starting && position >= 12'(i_cp_len);
  assign symbol_end = position == 12'(i_cp_len) + i_points - 1'b1;
  assign word_end = body[1:0] == 2'd3;

  always_comb begin
    state_nxt = state_r;
    position_nxt = position_r;
    symbol_nxt = symbol_r;
    completed_nxt = completed_r;
    symbol_base_nxt = symbol_base_r;
    drops_nxt = drops_r;

    if (i_take_drops) begin
      drops_nxt[i_take_parity] = '0;
    end

    if (i_open || i_close) begin
      state_nxt = i_open ? STATE_WAIT : STATE_IDLE;
      position_nxt = '0;
      symbol_nxt = '0;
      completed_nxt = '0;
      symbol_base_nxt = i_frame_base;
      drops_nxt = '0;
    end else if (state_r == STATE_WAIT && i_window_end) begin
      state_nxt = STATE_RUN;
    end

    if (starting) begin
      state_nxt = STATE_RUN;
    end

    if (take) begin
      position_nxt = position + 1'b1;
      if (in_body && !o_ready && drops_nxt[symbol_nxt[0]] != '1) begin
        drops_nxt[symbol_nxt[0]] = drops_nxt[symbol_nxt[0]] + 1'b1;
      end
      if (symbol_end) begin
        position_nxt = '0;
        symbol_nxt = symbol_nxt + 1'b1;
        completed_nxt = completed_nxt + 1'b1;
        symbol_base_nxt = symbol_base_nxt + word_addr_t'(i_points[11:2]);
        if (symbol_r == i_num_symbols) begin
          state_nxt = STATE_IDLE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      position_r <= '0;
      symbol_r <= '0;
      completed_r <= '0;
      symbol_base_r <= '0;
      drops_r <= '0;
    end else begin
      state_r <= state_nxt;
      position_r <= position_nxt;
      symbol_r <= symbol_nxt;
      completed_r <= completed_nxt;
      symbol_base_r <= symbol_base_nxt;
      drops_r <= drops_nxt;
    end
  end

  // word gather and pending write
  always_ff @(posedge i_clk) begin
    if (take && in_body && !word_end) begin
      gather_r[body[1:0]] <= i_data;
    end
    if (take && in_body && word_end && o_ready) begin
      pending_addr_r <= word;
      pending_data_r <= {i_data, gather_r[2], gather_r[1], gather_r[0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (take && in_body && word_end && o_ready) begin
      pending_r <= 1'b1;
    end else if (i_write_done) begin
      pending_r <= 1'b0;
    end
  end

  assign o_completed = completed_r;
  assign o_drops = drops_r;
  assign o_write_valid = pending_r;
  assign o_write_addr = pending_addr_r;
  assign o_write_data = pending_data_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && in_body && word_end && o_ready |-> !pending_r || i_write_done);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_done |-> pending_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) running |-> position_r < 12'(i_cp_len) + i_points);

endmodule
