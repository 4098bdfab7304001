module bnc_dma_write
  import bnc_pkg::*;
#(
    parameter int CLIENTS = DMA_WRITERS,
    parameter int HAZARD_CLIENT = DMA_WRITER_HARQ,
    parameter int HAZARD_DEPTH = 4,
    parameter int OUTSTANDING = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_bus_rst_n,
    input  user_cfg_t  [   NUM_USERS-1:0]           i_users,
    input  logic       [     CLIENTS-1:0]           i_req_valid,
    output logic       [     CLIENTS-1:0]           o_req_ready,
    input  dma_req_t   [     CLIENTS-1:0]           i_req,
    input  logic       [     CLIENTS-1:0]           i_data_valid,
    output logic       [     CLIENTS-1:0]           o_data_ready,
    input  dma_wdata_t [     CLIENTS-1:0]           i_data,
    output logic       [     CLIENTS-1:0]           o_done_valid,
    input  logic       [     CLIENTS-1:0]           i_done_grant,
    output dma_done_t  [     CLIENTS-1:0]           o_done,
    output logic       [HAZARD_DEPTH-1:0]           o_hazard_valid,
    output addr_t      [HAZARD_DEPTH-1:0]           o_hazard_start,
    output logic       [HAZARD_DEPTH-1:0][ADDR_W:0] o_hazard_end,
    output logic                                    o_awvalid,
    input  logic                                    i_awready,
    output logic       [    AXI_ID_W-1:0]           o_awid,
    output addr_t                                   o_awaddr,
    output logic       [             7:0]           o_awlen,
    output logic                                    o_wvalid,
    input  logic                                    i_wready,
    output logic       [  AXI_DATA_W-1:0]           o_wdata,
    output logic                                    o_wlast,
    input  logic                                    i_bvalid,
    output logic                                    o_bready,
    input  logic       [    AXI_ID_W-1:0]           i_bid,
    input  logic       [             1:0]           i_bresp
);

  localparam int CLIENT_W = $clog2(CLIENTS);
  localparam int LEN_W = 5;
  localparam int BURST_MAX = 16;
  localparam int END_W = ADDR_W + 1;
  localparam int ORDER_DEPTH = 4;
  localparam int PENDING_W = $clog2(ORDER_DEPTH + 1);
  localparam int ORDER_INDEX_W = $clog2(ORDER_DEPTH);
  localparam int HAZARD_INDEX_W = $clog2(HAZARD_DEPTH);
  localparam int HAZARD_COUNT_W = $clog2(HAZARD_DEPTH + 1);
  localparam int RECORD_COUNT_W = $clog2(OUTSTANDING + 1);

  typedef enum logic [2:0] {
    CLIENT_IDLE,
    CLIENT_END,
    CLIENT_CHECK,
    CLIENT_ISSUE,
    CLIENT_DISCARD
  } client_state_e;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [LEN_W-1:0]    len;
    logic                last;
  } order_t;

  // one per burst, or one per refused request
  typedef struct packed {
    logic  window;
    logic  last;
    job_t  job;
    user_t user;
  } record_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } bresp_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } wbeat_t;

  function automatic logic [LEN_W-1:0] burst_length(logic [7:0] page_beat,
                                                    logic [BEATS_W-1:0] remaining);
    logic [8:0] to_boundary;
    logic [BEATS_W-1:0] length;
    to_boundary = 9'd256 - {1'b0, page_beat};
    length = (remaining < BEATS_W'(BURST_MAX)) ? remaining : BEATS_W'(BURST_MAX);
    if (BEATS_W'(to_boundary) < length) begin
      length = BEATS_W'(to_boundary);
    end
    return LEN_W'(length);
  endfunction

  client_state_e [CLIENTS-1:0] state_r;
  client_state_e [CLIENTS-1:0] state_nxt;
  addr_t [CLIENTS-1:0] addr_r;
  logic [CLIENTS-1:0][END_W-1:0] end_r;
  logic [CLIENTS-1:0][BEATS_W-1:0] remaining_r;
  user_t [CLIENTS-1:0] user_r;
  job_t [CLIENTS-1:0] job_r;
  addr_t [CLIENTS-1:0] base_r;
  logic [CLIENTS-1:0][END_W-1:0] limit_r;
  logic [CLIENTS-1:0][PENDING_W-1:0] pending_r;
  logic [CLIENTS-1:0][PENDING_W-1:0] pending_nxt;
  logic [CLIENTS-1:0] error_r;
  logic [CLIENTS-1:0][LEN_W-1:0] length;
  logic [CLIENTS-1:0] request;
  logic [CLIENTS-1:0] req_open;
  logic [CLIENTS-1:0] req_take;
  logic [CLIENTS-1:0] discard_take;
  logic [CLIENTS-1:0] grant;
  logic [CLIENT_W-1:0] grant_index;
  logic issue;

  // records
  logic [CLIENTS-1:0] record_push;
  record_t [CLIENTS-1:0] record_in;
  logic [CLIENTS-1:0] record_ready;
  logic [CLIENTS-1:0] record_valid;
  logic [CLIENTS-1:0] record_pop;
  record_t [CLIENTS-1:0] record_head;
  logic [CLIENTS-1:0][RECORD_COUNT_W-1:0] record_count;
  logic [CLIENTS-1:0][RECORD_COUNT_W-1:0] record_count_nxt;

  // aw register
  logic awvalid_r;
  logic [AXI_ID_W-1:0] awid_r;
  addr_t awaddr_r;
  logic [7:0] awlen_r;
  logic aw_free;

  // w order
  logic order_push;
  order_t order_in;
  order_t order_held_r;
  logic order_ready;
  logic [PENDING_W-1:0] order_slots_r;
  logic aw_take;
  logic order_valid;
  logic order_pop;
  order_t order_head;
  order_t [ORDER_DEPTH-1:0] order_store_r;
  logic [ORDER_INDEX_W-1:0] order_read_r;
  logic [ORDER_INDEX_W-1:0] order_read_nxt;
  logic [ORDER_INDEX_W-1:0] order_write_r;
  logic [PENDING_W-1:0] order_count_r;
  logic [PENDING_W-1:0] order_count_nxt;
  order_t order_head_r;
  order_t order_head_nxt;
  logic order_valid_r;
  logic [LEN_W-1:0] beat_r;
  logic w_in_valid;
  logic w_in_ready;
  wbeat_t w_in;
  wbeat_t w_out;
  logic w_take;

  // b path
  logic b_valid;
  logic b_ready;
  bresp_t b_in;
  bresp_t b_head;
  logic b_error;

  // hazard ranges of the hazard client
  logic [HAZARD_DEPTH-1:0] hazard_valid_r;
  addr_t [HAZARD_DEPTH-1:0] hazard_start_r;
  logic [HAZARD_DEPTH-1:0][END_W-1:0] hazard_end_r;
  logic [HAZARD_INDEX_W-1:0] hazard_head_r;
  logic [HAZARD_INDEX_W-1:0] hazard_tail_r;
  logic [HAZARD_COUNT_W-1:0] hazard_count_r;
  logic [HAZARD_COUNT_W-1:0] hazard_count_nxt;
  logic hazard_push;
  logic hazard_pop;

  // port copies
  logic [CLIENTS-1:0] req_ready_r;
  logic [CLIENTS-1:0] data_ready_r;
  logic awvalid_port_r;
  logic wvalid_port_r;
  logic bready_port_r;
  logic w_valid;
  logic w_ready_nxt;
  logic b_skid_ready;

  // client front ends
  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      length[client] = burst_length(addr_r[client][11:4], remaining_r[client]);
      request[client] = state_r[client] == CLIENT_ISSUE && record_ready[client];
      req_open[client] = state_r[client] == CLIENT_IDLE &&
          (client != HAZARD_CLIENT || hazard_count_r != HAZARD_COUNT_W'(HAZARD_DEPTH));
      req_take[client] = i_req_valid[client] && req_open[client];
    end
  end

  assign aw_free = !awvalid_r || i_awready;
  assign issue   = aw_free && order_slots_r != PENDING_W'(ORDER_DEPTH) && request != '0;
  assign aw_take = awvalid_r && i_rst_n && i_awready;

  bnc_rr_arbiter #(
      .N(CLIENTS)
  ) u_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (request),
      .i_advance    (issue),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      state_nxt[client] = state_r[client];
      case (state_r[client])
        CLIENT_IDLE: begin
          if (req_take[client]) begin
            state_nxt[client] = CLIENT_END;
          end
        end
        CLIENT_END: state_nxt[client] = CLIENT_CHECK;
        CLIENT_CHECK: begin
          if (addr_r[client] >= base_r[client] && end_r[client] <= limit_r[client]) begin
            state_nxt[client] = CLIENT_ISSUE;
          end else begin
            state_nxt[client] = CLIENT_DISCARD;
          end
        end
        CLIENT_ISSUE: begin
          if (issue && grant[client] && remaining_r[client] == BEATS_W'(length[client])) begin
            state_nxt[client] = CLIENT_IDLE;
          end
        end
        default: begin
          if (discard_take[client] && remaining_r[client] == BEATS_W'(1)) begin
            state_nxt[client] = CLIENT_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int client = 0; client < CLIENTS; client++) begin
        state_r[client] <= CLIENT_IDLE;
      end
      remaining_r <= '0;
    end else begin
      state_r <= state_nxt;
      for (int client = 0; client < CLIENTS; client++) begin
        if (state_r[client] == CLIENT_IDLE && req_take[client]) begin
          remaining_r[client] <= i_req[client].beats;
        end else if (state_r[client] == CLIENT_ISSUE && issue && grant[client]) begin
          remaining_r[client] <= remaining_r[client] - BEATS_W'(length[client]);
        end else if (state_r[client] == CLIENT_DISCARD && discard_take[client]) begin
          remaining_r[client] <= remaining_r[client] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int client = 0; client < CLIENTS; client++) begin
      if (state_r[client] == CLIENT_IDLE && req_take[client]) begin
        addr_r[client] <= {i_req[client].addr[ADDR_W-1:4], 4'b0};
        user_r[client] <= i_req[client].user;
        job_r[client]  <= i_req[client].job;
      end else if (state_r[client] == CLIENT_ISSUE && issue && grant[client]) begin
        addr_r[client] <= addr_r[client] + ADDR_W'({length[client], 4'b0});
      end
      if (state_r[client] == CLIENT_END) begin
        end_r[client]   <= END_W'(addr_r[client]) + END_W'({remaining_r[client], 4'b0});
        base_r[client]  <= i_users[user_r[client]].window_base;
        limit_r[client] <= END_W'(i_users[user_r[client]].window_limit);
      end
    end
  end

  // burst and refusal records
  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      record_push[client] = 1'b0;
      record_in[client].job = job_r[client];
      record_in[client].user = user_r[client];
      record_in[client].window = state_r[client] == CLIENT_DISCARD;
      record_in[client].last = 1'b1;
      if (state_r[client] == CLIENT_ISSUE) begin
        record_push[client] = issue && grant[client];
        record_in[client].last = remaining_r[client] == BEATS_W'(length[client]);
      end else if (state_r[client] == CLIENT_DISCARD) begin
        record_push[client] = discard_take[client] && remaining_r[client] == BEATS_W'(1);
      end
    end
  end

  for (genvar client = 0; client < CLIENTS; client++) begin : g_record
    bnc_fifo #(
        .WIDTH($bits(record_t)),
        .DEPTH(OUTSTANDING)
    ) u_record (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(record_push[client]),
        .o_push_ready(record_ready[client]),
        .i_push_data (record_in[client]),
        .o_pop_valid (record_valid[client]),
        .i_pop_ready (record_pop[client]),
        .o_pop_data  (record_head[client]),
        .o_count     (record_count[client])
    );
  end

  // address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (aw_free) begin
      awvalid_r <= issue;
    end
  end

  // The AW registers and order_held_r both take the client number, and both
  // are kept, so that synthesis does not merge them into one register that
  // drives the port and the order queue.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (issue) begin
      order_held_r <= order_in;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (issue) begin
      awid_r   <= AXI_ID_W'(grant_index);
      awaddr_r <= addr_r[grant_index];
      awlen_r  <= 8'(LEN_W'(length[grant_index] - 1'b1));
    end
  end

  assign o_awvalid = awvalid_port_r;
  assign o_awid = awid_r;
  assign o_awaddr = awaddr_r;
  assign o_awlen = awlen_r;

  // write data in address order, queued once the address is taken so that no
  // beat is offered ahead of its AW; slots are reserved at issue
  assign order_push = issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_slots_r <= '0;
    end else begin
      case ({
        issue, order_pop
      })
        2'b10:   order_slots_r <= order_slots_r + 1'b1;
        2'b01:   order_slots_r <= order_slots_r - 1'b1;
        default: ;
      endcase
    end
  end

  assign order_in.client = grant_index;
  assign order_in.len = length[grant_index];
  assign order_in.last = remaining_r[grant_index] == BEATS_W'(length[grant_index]);

  // The order queue keeps its head in registers, because the head's client
  // selects the data-ready output a cycle ahead.
  assign order_count_nxt = order_count_r + PENDING_W'(aw_take) - PENDING_W'(order_pop);
  assign order_read_nxt = order_read_r + ORDER_INDEX_W'(order_pop);
  assign order_head_nxt = (aw_take && order_write_r == order_read_nxt) ? order_held_r :
      order_store_r[order_read_nxt];
  assign order_valid = order_valid_r;
  assign order_head = order_head_r;
  assign order_ready = order_count_r != PENDING_W'(ORDER_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_read_r  <= '0;
      order_write_r <= '0;
      order_count_r <= '0;
      order_valid_r <= 1'b0;
    end else begin
      order_read_r  <= order_read_nxt;
      order_write_r <= order_write_r + ORDER_INDEX_W'(aw_take);
      order_count_r <= order_count_nxt;
      order_valid_r <= order_count_nxt != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      order_store_r[order_write_r] <= order_held_r;
    end
    order_head_r <= order_head_nxt;
  end

  assign w_in_valid = order_valid && i_data_valid[order_head.client];
  assign w_in.data = i_data[order_head.client].data;
  assign w_in.last = beat_r == order_head.len - 1'b1;
  assign w_take = w_in_valid && w_in_ready;
  assign order_pop = w_take && w_in.last;

  // A refused request drains its beats only after the client's earlier
  // bursts have taken theirs, because they share the client's data stream.
  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      discard_take[client] = i_rst_n && state_r[client] == CLIENT_DISCARD &&
          pending_r[client] == '0 && record_ready[client] && i_data_valid[client];
      pending_nxt[client] = pending_r[client];
      case ({
        order_push && grant_index == CLIENT_W'(client),
        order_pop && order_head.client == CLIENT_W'(client)
      })
        2'b10:   pending_nxt[client] = pending_r[client] + 1'b1;
        2'b01:   pending_nxt[client] = pending_r[client] - 1'b1;
        default: ;
      endcase
      record_count_nxt[client] = record_count[client] +
          RECORD_COUNT_W'(record_push[client] && record_ready[client]) -
          RECORD_COUNT_W'(record_valid[client] && record_pop[client]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      pending_r <= '0;
    end else begin
      if (w_take) begin
        beat_r <= w_in.last ? '0 : beat_r + 1'b1;
      end
      pending_r <= pending_nxt;
    end
  end

  bnc_skid #(
      .WIDTH($bits(wbeat_t))
  ) u_w_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_in_valid),
      .o_ready(w_in_ready),
      .i_data (w_in),
      .o_valid(w_valid),
      .i_ready(i_wready),
      .o_data (w_out)
  );

  assign o_wdata = w_out.data;
  assign o_wlast = w_out.last;

  // responses
  bnc_skid #(
      .WIDTH($bits(bresp_t))
  ) u_b_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_bvalid),
      .o_ready(b_skid_ready),
      .i_data (b_in),
      .o_valid(b_valid),
      .i_ready(b_ready),
      .o_data (b_head)
  );

  assign b_in.id   = i_bid;
  assign b_in.resp = i_bresp;
  assign b_error   = b_head.resp[1];

  // A refused request completes from its record without a response. A burst
  // record waits for its response, and only the last one of a request
  // reports, in the cycle the done arbiter grants it.
  always_comb begin
    b_ready = 1'b0;
    for (int client = 0; client < CLIENTS; client++) begin
      o_done[client].job = record_head[client].job;
      o_done[client].user = record_head[client].user;
      o_done[client].is_read = 1'b0;
      o_done[client].client = 2'(client);
      o_done[client].window = record_head[client].window;
      o_done[client].error = !record_head[client].window && (error_r[client] || b_error);
      o_done_valid[client] = 1'b0;
      record_pop[client] = 1'b0;
      if (record_valid[client]) begin
        if (record_head[client].window) begin
          o_done_valid[client] = 1'b1;
          record_pop[client]   = i_done_grant[client];
        end else if (b_valid && b_head.id == AXI_ID_W'(client)) begin
          o_done_valid[client] = record_head[client].last;
          record_pop[client] = !record_head[client].last || i_done_grant[client];
          b_ready = record_pop[client];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        if (record_pop[client] && !record_head[client].window) begin
          error_r[client] <= !record_head[client].last && (error_r[client] || b_error);
        end
      end
    end
  end

  // outstanding ranges of the hazard client
  assign hazard_push = req_take[HAZARD_CLIENT];
  assign hazard_pop  = record_pop[HAZARD_CLIENT] && record_head[HAZARD_CLIENT].last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hazard_valid_r <= '0;
      hazard_head_r  <= '0;
      hazard_tail_r  <= '0;
      hazard_count_r <= '0;
    end else begin
      if (hazard_push) begin
        hazard_valid_r[hazard_tail_r] <= 1'b1;
        hazard_tail_r <= hazard_tail_r + 1'b1;
      end
      if (hazard_pop) begin
        hazard_valid_r[hazard_head_r] <= 1'b0;
        hazard_head_r <= hazard_head_r + 1'b1;
      end
      hazard_count_r <= hazard_count_nxt;
    end
  end

  always_comb begin
    hazard_count_nxt = hazard_count_r;
    case ({
      hazard_push, hazard_pop
    })
      2'b10:   hazard_count_nxt = hazard_count_r + 1'b1;
      2'b01:   hazard_count_nxt = hazard_count_r - 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (hazard_push) begin
      hazard_start_r[hazard_tail_r] <= {i_req[HAZARD_CLIENT].addr[ADDR_W-1:4], 4'b0};
      hazard_end_r[hazard_tail_r] <= END_W'({i_req[HAZARD_CLIENT].addr[ADDR_W-1:4], 4'b0}) +
          END_W'({i_req[HAZARD_CLIENT].beats, 4'b0});
    end
  end

  assign o_hazard_valid = hazard_valid_r;
  assign o_hazard_start = hazard_start_r;
  assign o_hazard_end = hazard_end_r;

  // Client handshakes are registers formed from the next state. They also take
  // i_bus_rst_n, so that they are low in the cycles of the unit's reset without
  // a gate after them. The data ready follows the order head and the skid
  // ready of the next cycle, and a refused request's room.
  assign w_ready_nxt = !(w_valid && !i_wready && (!w_in_ready || w_in_valid));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_ready_r  <= {CLIENTS{i_bus_rst_n}};
      data_ready_r <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        req_ready_r[client] <= i_bus_rst_n && state_nxt[client] == CLIENT_IDLE &&
            (client != HAZARD_CLIENT || hazard_count_nxt != HAZARD_COUNT_W'(HAZARD_DEPTH));
        data_ready_r[client] <= i_bus_rst_n && ((order_count_nxt != '0 && w_ready_nxt &&
            order_head_nxt.client == CLIENT_W'(client)) || (state_nxt[client] == CLIENT_DISCARD &&
            pending_nxt[client] == '0 && record_count_nxt[client] != RECORD_COUNT_W'(OUTSTANDING)));
      end
    end
  end

  assign o_req_ready  = req_ready_r;
  assign o_data_ready = data_ready_r;

  // The AXI4 handshakes are registers that also clear while i_bus_rst_n is
  // low, so that the parent gates each with i_bus_rst_n alone and they are
  // low from the first cycle of a reset. The valid and ready of the two skids
  // follow their next state.
  always_ff @(posedge i_clk) begin
    if (!i_bus_rst_n || !i_rst_n) begin
      awvalid_port_r <= 1'b0;
      wvalid_port_r  <= 1'b0;
      bready_port_r  <= i_bus_rst_n;
    end else begin
      awvalid_port_r <= aw_free ? issue : awvalid_r;
      wvalid_port_r  <= (w_valid && !i_wready) || !w_in_ready || (w_in_valid && w_in_ready);
      bready_port_r  <= !(b_valid && !b_ready && (!b_skid_ready || i_bvalid));
    end
  end

  assign o_wvalid = wvalid_port_r;
  assign o_bready = bready_port_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_awvalid == awvalid_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wvalid == w_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bready == b_skid_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_valid_r |-> order_head_r == order_store_r[order_read_r]);

  for (genvar client = 0; client < CLIENTS; client++) begin : g_ready_checks
    assert property (@(posedge i_clk) o_req_ready[client] == (req_open[client] && i_rst_n));

    assert property (@(posedge i_clk)
        o_data_ready[client] == (i_rst_n && ((order_valid && w_in_ready &&
        order_head.client == CLIENT_W'(client)) || (state_r[client] == CLIENT_DISCARD &&
        pending_r[client] == '0 && record_ready[client]))));
  end

  if (HAZARD_DEPTH != 2 ** HAZARD_INDEX_W) begin : g_hazard_check
    $error("bnc_dma_write needs a power-of-two HAZARD_DEPTH");
  end

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[client] && o_req_ready[client] |-> i_req[client].beats != '0);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        discard_take[client] |-> i_data[client].last == (remaining_r[client] == BEATS_W'(1)));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        discard_take[client] |-> !(order_valid && order_head.client == CLIENT_W'(client)));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_done_grant[client] |-> o_done_valid[client]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_take |-> i_data[order_head.client].last == (w_in.last && order_head.last));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid |-> b_head.id < AXI_ID_W'(CLIENTS) && record_valid[b_head.id[CLIENT_W-1:0]]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=> o_awvalid && $stable(
      {o_awid, o_awaddr, o_awlen}
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid |-> {1'b0, o_awaddr[11:4]} + {1'b0, o_awlen} <= 9'd255);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hazard_pop && hazard_count_r == '0));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> order_ready)
  else $error("write order queue full at an address transfer");


endmodule
