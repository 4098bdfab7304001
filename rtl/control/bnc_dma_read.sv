module bnc_dma_read
  import bnc_pkg::*;
#(
    parameter int HAZARD_DEPTH = 4,
    parameter int OUTSTANDING  = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_bus_rst_n,
    input  user_cfg_t  [   NUM_USERS-1:0]           i_users,
    input  logic                                    i_req_valid,
    output logic                                    o_req_ready,
    input  dma_req_t                                i_req,
    output logic                                    o_data_valid,
    input  logic                                    i_data_ready,
    output dma_rdata_t                              o_data,
    output logic                                    o_done_valid,
    input  logic                                    i_done_grant,
    output dma_done_t                               o_done,
    input  logic       [HAZARD_DEPTH-1:0]           i_hazard_valid,
    input  addr_t      [HAZARD_DEPTH-1:0]           i_hazard_start,
    input  logic       [HAZARD_DEPTH-1:0][ADDR_W:0] i_hazard_end,
    output logic                                    o_arvalid,
    input  logic                                    i_arready,
    output logic       [    AXI_ID_W-1:0]           o_arid,
    output addr_t                                   o_araddr,
    output logic       [             7:0]           o_arlen,
    input  logic                                    i_rvalid,
    output logic                                    o_rready,
    input  logic       [    AXI_ID_W-1:0]           i_rid,
    input  logic       [  AXI_DATA_W-1:0]           i_rdata,
    input  logic       [             1:0]           i_rresp,
    input  logic                                    i_rlast
);

  localparam int LEN_W = 5;
  localparam int BURST_MAX = 16;
  localparam int END_W = ADDR_W + 1;
  localparam int RECORD_COUNT_W = $clog2(OUTSTANDING + 1);
  localparam logic [AXI_ID_W-1:0] READ_ID = '0;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_END,
    READ_CHECK,
    READ_HAZARD,
    READ_ISSUE,
    READ_REFUSE
  } read_state_e;

  typedef struct packed {
    logic               window;
    logic               last;
    logic [BEATS_W-1:0] count;
    job_t               job;
    user_t              user;
  } record_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } rbeat_t;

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

  read_state_e state_r;
  read_state_e state_nxt;
  addr_t addr_r;
  logic [END_W-1:0] end_r;
  logic [BEATS_W-1:0] remaining_r;
  user_t user_r;
  job_t job_r;
  addr_t base_r;
  logic [END_W-1:0] limit_r;
  logic overlap_r;
  logic [LEN_W-1:0] length;
  logic issue;
  logic aw_free;

  logic record_push;
  record_t record_in;
  logic record_ready;
  logic record_valid;
  logic record_pop;
  record_t record_head;
  logic [RECORD_COUNT_W-1:0] unused_record_count;

  logic arvalid_r;
  addr_t araddr_r;
  logic [7:0] arlen_r;

  logic r_valid;
  logic r_ready;
  rbeat_t r_in;
  rbeat_t r_head;
  logic [BEATS_W-1:0] beat_r;
  logic beat_last;
  logic request_last;
  logic take;
  logic beat_valid;
  logic beat_ready;
  dma_rdata_t beat;
  logic error_r;
  logic done_valid_r;
  logic req_ready_r;
  logic arvalid_port_r;
  logic rready_port_r;
  logic r_skid_ready;
  logic data_valid_r;
  logic out_valid;
  logic done_valid_nxt;
  logic done_pending;
  dma_done_t done_r;

  // front end
  assign length  = burst_length(addr_r[11:4], remaining_r);
  assign aw_free = !arvalid_r || i_arready;
  assign issue   = state_r == READ_ISSUE && aw_free && record_ready;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      READ_IDLE: begin
        if (i_req_valid) begin
          state_nxt = READ_END;
        end
      end
      READ_END: state_nxt = READ_CHECK;
      READ_CHECK: begin
        if (addr_r >= base_r && end_r <= limit_r) begin
          state_nxt = READ_HAZARD;
        end else begin
          state_nxt = READ_REFUSE;
        end
      end
      READ_HAZARD: begin
        if (!overlap_r) begin
          state_nxt = READ_ISSUE;
        end
      end
      READ_ISSUE: begin
        if (issue && remaining_r == BEATS_W'(length)) begin
          state_nxt = READ_IDLE;
        end
      end
      default: begin
        if (record_ready) begin
          state_nxt = READ_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= READ_IDLE;
      remaining_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == READ_IDLE && i_req_valid) begin
        remaining_r <= i_req.beats;
      end else if (issue) begin
        remaining_r <= remaining_r - BEATS_W'(length);
      end
    end
  end

  // Request ready, formed from the next state. It also takes i_bus_rst_n, so
  // that it is low in the cycles of the unit's reset without a gate after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_ready_r <= i_bus_rst_n;
    end else begin
      req_ready_r <= i_bus_rst_n && state_nxt == READ_IDLE;
    end
  end

  assign o_req_ready = req_ready_r;

  always_ff @(posedge i_clk) begin
    if (state_r == READ_IDLE && i_req_valid) begin
      addr_r <= {i_req.addr[ADDR_W-1:4], 4'b0};
      user_r <= i_req.user;
      job_r  <= i_req.job;
    end else if (issue) begin
      addr_r <= addr_r + ADDR_W'({length, 4'b0});
    end
    if (state_r == READ_END) begin
      end_r   <= END_W'(addr_r) + END_W'({remaining_r, 4'b0});
      base_r  <= i_users[user_r].window_base;
      limit_r <= END_W'(i_users[user_r].window_limit);
    end
  end

  // Write-backs accepted before the check cycle hold the read back.
  always_ff @(posedge i_clk) begin
    overlap_r <= 1'b0;
    for (int entry = 0; entry < HAZARD_DEPTH; entry++) begin
      if (i_hazard_valid[entry] && END_W'(addr_r) < i_hazard_end[entry] &&
          END_W'(i_hazard_start[entry]) < end_r) begin
        overlap_r <= 1'b1;
      end
    end
  end

  // records
  assign record_push = issue || (state_r == READ_REFUSE && record_ready);
  assign record_in.window = state_r == READ_REFUSE;
  assign record_in.last = state_r == READ_REFUSE || remaining_r == BEATS_W'(length);
  assign record_in.count = (state_r == READ_REFUSE) ? remaining_r : BEATS_W'(length);
  assign record_in.job = job_r;
  assign record_in.user = user_r;

  bnc_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(OUTSTANDING)
  ) u_record (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(record_push),
      .o_push_ready(record_ready),
      .i_push_data (record_in),
      .o_pop_valid (record_valid),
      .i_pop_ready (record_pop),
      .o_pop_data  (record_head),
      .o_count     (unused_record_count)
  );

  // address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (aw_free) begin
      arvalid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      araddr_r <= addr_r;
      arlen_r  <= 8'(LEN_W'(length - 1'b1));
    end
  end

  // The AXI4 handshakes are registers that also clear while i_bus_rst_n is
  // low, so that the parent gates each with i_bus_rst_n alone. The ready
  // follows the next state of the data skid.
  always_ff @(posedge i_clk) begin
    if (!i_bus_rst_n || !i_rst_n) begin
      arvalid_port_r <= 1'b0;
      rready_port_r  <= i_bus_rst_n;
    end else begin
      arvalid_port_r <= aw_free ? issue : arvalid_r;
      rready_port_r  <= !(r_valid && !r_ready && (!r_skid_ready || i_rvalid));
    end
  end

  assign o_arvalid = arvalid_port_r;
  assign o_rready = rready_port_r;
  assign o_arid = READ_ID;
  assign o_araddr = araddr_r;
  assign o_arlen = arlen_r;

  // data, with refused requests filled by error beats
  assign r_in.id = i_rid;
  assign r_in.data = i_rdata;
  assign r_in.resp = i_rresp;
  assign r_in.last = i_rlast;

  bnc_skid #(
      .WIDTH($bits(rbeat_t))
  ) u_r_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rvalid),
      .o_ready(r_skid_ready),
      .i_data (r_in),
      .o_valid(r_valid),
      .i_ready(r_ready),
      .o_data (r_head)
  );

  assign beat_last = beat_r == record_head.count - 1'b1;
  assign request_last = record_head.last && beat_last;

  always_comb begin
    beat_valid = 1'b0;
    beat.data  = '0;
    beat.error = 1'b1;
    beat.last  = request_last;
    if (record_valid && !(request_last && done_pending)) begin
      if (record_head.window) begin
        beat_valid = 1'b1;
      end else begin
        beat_valid = r_valid;
        beat.data  = r_head.data;
        beat.error = r_head.resp[1];
      end
    end
  end

  assign take = beat_valid && beat_ready;

  // output register, so that the beat's select does not reach rate recovery
  bnc_skid #(
      .WIDTH($bits(dma_rdata_t))
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_valid),
      .o_ready(beat_ready),
      .i_data (beat),
      .o_valid(out_valid),
      .i_ready(i_data_ready),
      .o_data (o_data)
  );

  // the output valid's own register, formed from the skid's next state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
    end else begin
      data_valid_r <= i_bus_rst_n && ((out_valid && !i_data_ready) || !beat_ready || take);
    end
  end

  assign o_data_valid = data_valid_r;
  assign r_ready = take && !record_head.window;
  assign record_pop = take && beat_last;

  // Every reader of done_valid_r, its own hold term included, sees it masked
  // by the reset. Otherwise the synthesized hold and arbiter grant logic can
  // carry an unknown power-up value through the reset.
  assign done_pending = done_valid_r && i_rst_n;

  always_comb begin
    done_valid_nxt = done_pending && !i_done_grant;
    if (take && request_last) begin
      done_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      error_r <= 1'b0;
      done_valid_r <= 1'b0;
      done_r <= '0;
    end else begin
      done_valid_r <= done_valid_nxt;
      if (take) begin
        beat_r  <= beat_last ? '0 : beat_r + 1'b1;
        error_r <= !request_last && (error_r || beat.error);
      end
      if (take && request_last) begin
        done_r.job <= record_head.job;
        done_r.user <= record_head.user;
        done_r.is_read <= 1'b1;
        done_r.client <= '0;
        done_r.window <= record_head.window;
        done_r.error <= !record_head.window && (error_r || beat.error);
      end
    end
  end

  assign o_done_valid = done_pending;
  assign o_done = done_r;

  // assertions
  assert property (@(posedge i_clk) o_req_ready == (state_r == READ_IDLE && i_rst_n));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arvalid == arvalid_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rready == r_skid_ready);

  assert property (@(posedge i_clk) o_data_valid == (out_valid && i_rst_n));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && o_req_ready |-> i_req.beats != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_ready |-> r_head.id == READ_ID && r_head.last == beat_last);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready |=> o_arvalid && $stable(
      {o_araddr, o_arlen}
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid |-> {1'b0, o_araddr[11:4]} + {1'b0, o_arlen} <= 9'd255);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid && !i_data_ready |=> o_data_valid && $stable(
      o_data
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_grant |-> done_pending);

endmodule
