module bnc_detect_sequencer
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  job_alloc_t   [ NUM_JOBS-1:0] i_jobs,
    input  logic                         i_head_valid,
    input  slot_t                        i_head_slot,
    input  logic         [ SYMBOL_W-1:0] i_head_symbol,
    input  frame_id_t                    i_head_frame,
    input  sc_t                          i_head_num_sc,
    input  logic         [          2:0] i_head_layers,
    output logic                         o_head_pop,
    input  logic                         i_weight_known,
    input  logic                         i_weight_complete,
    input  ring_addr_t                   i_weight_base,
    input  sc_t                          i_weight_written,
    input  slot_mark_t   [NUM_SLOTS-1:0] i_slot_marks,
    input  slot_mark_t   [NUM_SLOTS-1:0] i_next_slot_marks,
    input  slot_record_t [NUM_SLOTS-1:0] i_slot_records,
    input  logic                         i_room,
    input  logic                         i_hold,
    output logic                         o_busy,
    output logic                         o_issue,
    output logic                         o_rd_valid_next,
    output slot_t                        o_rd_slot_next,
    output sc_t                          o_rd_sc_next,
    output ring_addr_t                   o_rd_entry_next,
    output logic                         o_half_valid,
    output logic                         o_half,
    output logic         [          2:0] o_half_layers,
    output det_route_t   [LLR_LANES-1:0] o_half_routes,
    output logic                         o_owner_wr_valid,
    output slot_t                        o_owner_wr_slot,
    output sc_t                          o_owner_wr_sc,
    output owner_word_t                  o_owner_wr_data,
    output logic         [LLR_LANES-1:0] o_start_wr_valid,
    output cw_t          [LLR_LANES-1:0] o_start_wr_cw,
    output cw_start_t    [LLR_LANES-1:0] o_start_wr_data,
    output logic         [LLR_LANES-1:0] o_cw_start_valid,
    output cw_start_wr_t [LLR_LANES-1:0] o_cw_start,
    output logic                         o_sweep_done_valid_next,
    output sweep_done_t                  o_sweep_done
);

  localparam int COUNT_W = NUM_CW_JOB_W + 1;
  localparam int DONE_DELAY = SYMBOL_RD_LATENCY + 1;
  localparam logic [RING_W:0] RING_SIZE = (RING_W + 1)'(RING_ENTRIES);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_PREPARE,
    STATE_FIRST,
    STATE_SECOND
  } state_e;

  typedef struct packed {
    logic owned;
    job_t job;
  } layer_owner_t;

  typedef logic [COLUMN_W-1:0] column_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    cw_t                     cw_base;
    logic [NUM_CW_JOB_W-1:0] num_cw;
    modulation_e             modulation;
    column_t                 columns;
  } job_route_t;

  state_e state_r;
  sc_t sc_r;
  layer_owner_t [NUM_LAYERS-1:0] owner_r;
  layer_owner_t [NUM_LAYERS-1:0] owner_lookup;
  logic [NUM_JOBS-1:0] active_r;
  logic [NUM_JOBS-1:0] in_range;
  logic [NUM_LAYERS-1:0][NUM_JOBS-1:0] candidates;
  column_t [NUM_JOBS-1:0] column_r;
  count_t [NUM_JOBS-1:0] codeword_r;
  det_route_t [LLR_LANES-1:0] first_routes_r;
  logic issued_r;

  logic owned;
  logic weight_ready;
  logic go;
  logic route_step;
  logic symbol_end;
  logic [RING_W:0] entry_sum;
  ring_addr_t entry;

  layer_owner_t [LLR_LANES-1:0] lane_owner;
  column_t [LLR_LANES-1:0] lane_column;
  count_t [LLR_LANES-1:0] lane_codeword;
  column_t [LLR_LANES-1:0] next_column;
  count_t [LLR_LANES-1:0] next_codeword;
  det_route_t [LLR_LANES-1:0] routes;

  // jobs of the head frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        active_r[job] <= i_head_valid && i_jobs[job].valid && !i_jobs[job].stopped &&
            i_jobs[job].frame_id == i_head_frame;
      end
    end
  end

  // The routing fields of the jobs are taken from a registered copy, to keep the job table off
  // the path into the position counters. A job's fields hold while it takes part in a sweep.
  job_route_t [NUM_JOBS-1:0] job_route_r;

  always_ff @(posedge i_clk) begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      job_route_r[job] <= '{
          cw_base: i_jobs[job].cw_base,
          num_cw: i_jobs[job].num_cw,
          modulation: i_jobs[job].modulation,
          columns: i_jobs[job].columns
      };
    end
  end

  // owners of subcarrier sc_r
  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      in_range[job] = 1'b0;
      for (int range = 0; range < NUM_RANGES; range++) begin
        if (2'(range) <= i_jobs[job].last_range && sc_r >= i_jobs[job].ranges[range].first &&
            sc_r <= i_jobs[job].ranges[range].last) begin
          in_range[job] = 1'b1;
        end
      end
    end
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      owner_lookup[layer] = '0;
      for (int job = 0; job < NUM_JOBS; job++) begin
        candidates[layer][job] = active_r[job] && in_range[job] &&
            i_jobs[job].layer_mask[layer] && 3'(layer) < i_head_layers;
      end
      for (int job = NUM_JOBS - 1; job >= 0; job--) begin
        if (candidates[layer][job]) begin
          owner_lookup[layer].owned = 1'b1;
          owner_lookup[layer].job   = job_t'(job);
        end
      end
    end
  end

  // issue decision
  always_comb begin
    owned = 1'b0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      owned = owned | owner_r[layer].owned;
    end
  end

  assign weight_ready = i_weight_known && (i_weight_complete || sc_r < i_weight_written);
  assign go = state_r == STATE_FIRST && (!owned || (weight_ready && i_room && !i_hold));

  // an owned subcarrier that is ready, or the second half of one just issued, keeps passes out
  assign o_busy = (state_r == STATE_FIRST && owned && weight_ready && i_room) ||
      (state_r == STATE_SECOND && issued_r);
  assign route_step = go || state_r == STATE_SECOND;
  assign symbol_end = state_r == STATE_SECOND && sc_r >= i_head_num_sc;
  assign o_head_pop = symbol_end;
  assign o_issue = go && owned;

  assign entry_sum = (RING_W + 1)'(i_weight_base) + (RING_W + 1)'(sc_r);
  assign entry = (entry_sum >= RING_SIZE) ? RING_W'(entry_sum - RING_SIZE) : RING_W'(entry_sum);

  // routing, two layers per cycle in increasing layer order
  function automatic det_route_t route(
      input layer_owner_t owner, input column_t column, input count_t codeword, input cw_t cw_base,
      input logic [NUM_CW_JOB_W-1:0] num_cw, input modulation_e modulation, input column_t columns);
    det_route_t result;
    result = '0;
    if (owner.owned) begin
      result.valid = codeword < count_t'(num_cw);
      result.cw = cw_base + cw_t'(codeword);
      result.job = owner.job;
      result.bits = bits_per_symbol(modulation);
      result.column = column;
      result.columns = columns;
      result.last = (COLUMN_W + 1)'(column) + 1'b1 >= (COLUMN_W + 1)'(columns);
    end
    return result;
  endfunction

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      lane_owner[lane] = (state_r == STATE_SECOND) ? owner_r[LLR_LANES+lane] : owner_r[lane];
    end
  end

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_route
    cw_t cw_base;
    logic [NUM_CW_JOB_W-1:0] num_cw;
    modulation_e modulation;
    column_t columns;
    logic wrap;

    assign cw_base = job_route_r[lane_owner[lane].job].cw_base;
    assign num_cw = job_route_r[lane_owner[lane].job].num_cw;
    assign modulation = job_route_r[lane_owner[lane].job].modulation;
    assign columns = job_route_r[lane_owner[lane].job].columns;

    // a second element of the same job continues from the first
    if (lane == 0) begin : g_first
      assign lane_column[lane]   = column_r[lane_owner[lane].job];
      assign lane_codeword[lane] = codeword_r[lane_owner[lane].job];
    end else begin : g_next
      logic follows;

      assign follows = lane_owner[lane-1].owned && lane_owner[lane].job == lane_owner[lane-1].job;
      assign lane_column[lane] = follows ? next_column[lane-1] : column_r[lane_owner[lane].job];
      assign lane_codeword[lane] = follows ? next_codeword[lane-1] :
          codeword_r[lane_owner[lane].job];
    end

    assign routes[lane] = route(
        lane_owner[lane],
        lane_column[lane],
        lane_codeword[lane],
        cw_base,
        num_cw,
        modulation,
        columns
    );
    assign wrap = (COLUMN_W + 1)'(lane_column[lane]) + 1'b1 >= (COLUMN_W + 1)'(columns);
    assign next_column[lane] = wrap ? '0 : lane_column[lane] + 1'b1;
    assign next_codeword[lane] = (wrap && lane_codeword[lane] != '1) ?
        lane_codeword[lane] + 1'b1 : lane_codeword[lane];
  end

  // position counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_r   <= '0;
      codeword_r <= '0;
    end else if (state_r == STATE_PREPARE && i_head_symbol == SYMBOL_W'(1)) begin
      column_r   <= '0;
      codeword_r <= '0;
    end else if (route_step) begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        if (lane_owner[lane].owned) begin
          column_r[lane_owner[lane].job]   <= next_column[lane];
          codeword_r[lane_owner[lane].job] <= next_codeword[lane];
        end
      end
    end
  end

  // walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      sc_r <= '0;
      owner_r <= '0;
      issued_r <= 1'b0;
      first_routes_r <= '0;
    end else begin
      case (state_r)
        STATE_IDLE: begin
          sc_r <= '0;
          if (i_head_valid) begin
            state_r <= STATE_PREPARE;
          end
        end
        STATE_PREPARE: begin
          owner_r <= owner_lookup;
          state_r <= STATE_FIRST;
        end
        STATE_FIRST: begin
          if (go) begin
            sc_r <= sc_r + 1'b1;
            issued_r <= owned;
            first_routes_r <= routes;
            state_r <= STATE_SECOND;
          end else begin
            // refresh while waiting so that a job that stops releases the wait
            owner_r <= owner_lookup;
          end
        end
        default: begin
          owner_r <= owner_lookup;
          state_r <= symbol_end ? STATE_IDLE : STATE_FIRST;
        end
      endcase
    end
  end

  // Ring reads leave in the cycle after the issue. The guard is checked at the issue on the
  // marks that the registered copy takes next, which are the marks of the read's own cycle.
  logic read_r;
  logic stale;
  logic stale_next;
  logic stale_r;
  slot_t read_slot_r;

  assign stale_next = !mark_holds(
      i_next_slot_marks[i_head_slot], i_slot_records[i_head_slot].number
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= 1'b0;
      stale_r <= 1'b0;
    end else begin
      read_r  <= o_issue;
      stale_r <= read_r && stale;
    end
  end

  always_ff @(posedge i_clk) begin
    stale <= stale_next;
    if (o_issue) begin
      read_slot_r <= i_head_slot;
    end
  end

  assign o_rd_valid_next = o_issue && !stale_next;
  assign o_rd_slot_next = i_head_slot;
  assign o_rd_sc_next = sc_r;
  assign o_rd_entry_next = entry;

  // route stream to the datapath, both halves of a stale subcarrier marked rewritten
  det_route_t [LLR_LANES-1:0] half_routes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_half_valid <= 1'b0;
    end else begin
      o_half_valid <= o_issue || (state_r == STATE_SECOND && issued_r);
    end
  end

  always_ff @(posedge i_clk) begin
    o_half <= state_r == STATE_SECOND;
    o_half_layers <= i_head_layers;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    half_routes_r <= routes;
  end

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      o_half_routes[lane] = half_routes_r[lane];
      o_half_routes[lane].rewritten = half_routes_r[lane].valid && (o_half ? stale_r : stale);
    end
  end

  // owner map word, written once both halves are routed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_owner_wr_valid <= 1'b0;
    end else begin
      o_owner_wr_valid <= state_r == STATE_SECOND;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_SECOND) begin
      o_owner_wr_slot <= i_head_slot;
      o_owner_wr_sc   <= sc_r - 1'b1;
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        o_owner_wr_data[lane] <= '{
            owned: first_routes_r[lane].valid,
            cw: first_routes_r[lane].cw
        };
        o_owner_wr_data[LLR_LANES+lane] <= '{owned: routes[lane].valid, cw: routes[lane].cw};
      end
    end
  end

  // codeword start positions
  logic [LLR_LANES-1:0] start_valid;
  cw_start_t [LLR_LANES-1:0] start_data;

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      start_valid[lane] = route_step && routes[lane].valid && routes[lane].column == '0;
      start_data[lane] = '{
          slot: i_head_slot,
          symbol: i_head_symbol,
          sc: (state_r == STATE_SECOND) ? sc_r - 1'b1 : sc_r,
          layer: (state_r == STATE_SECOND) ? LAYER_W'(LLR_LANES + lane) : LAYER_W'(lane)
      };
    end
  end

  // The remapper's copy of the start records has registers of its own. These, the RAM-side
  // registers and the route registers hold the same values, and each is kept, because synthesis
  // merges equal registers and would hand the RAM's load back to the port.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_start_wr_valid <= '0;
    end else begin
      o_start_wr_valid <= start_valid;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      o_start_wr_cw[lane] <= routes[lane].cw;
      o_start_wr_data[lane] <= start_data[lane];
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cw_start_valid <= '0;
    end else begin
      o_cw_start_valid <= start_valid;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      o_cw_start[lane] <= '{cw: routes[lane].cw, start: start_data[lane]};
    end
  end

  // sweep done once the last read has returned
  logic [DONE_DELAY-2:0] done_valid_r;
  sweep_done_t [DONE_DELAY-1:0] done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= '0;
    end else begin
      done_valid_r <= {done_valid_r[DONE_DELAY-3:0], symbol_end};
    end
  end

  always_ff @(posedge i_clk) begin
    done_r[0] <= '{frame_id: i_head_frame, symbol: i_head_symbol, slot: i_head_slot};
    for (int stage = 1; stage < DONE_DELAY; stage++) begin
      done_r[stage] <= done_r[stage-1];
    end
  end

  // the report's valid is registered by the detector
  assign o_sweep_done_valid_next = done_valid_r[DONE_DELAY-2];
  assign o_sweep_done = done_r[DONE_DELAY-1];

  // assertions
  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_owner_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != STATE_IDLE |-> $onehot0(
        candidates[layer]
    ));
  end

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_route_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        route_step && lane_owner[lane].owned |-> routes[lane].valid);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        route_step && lane_owner[lane].owned |-> i_jobs[lane_owner[lane].job].columns != '0);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != STATE_IDLE |-> i_head_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |=> !o_issue);

  // no read of a slot under write or holding another symbol than the one swept
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_r && !stale |-> !i_slot_marks[read_slot_r].writing &&
      i_slot_marks[read_slot_r].number == i_slot_records[read_slot_r].number);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_half_valid && !o_half |-> read_r);

endmodule
