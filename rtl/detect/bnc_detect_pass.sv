module bnc_detect_pass
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  job_alloc_t   [  NUM_JOBS-1:0]      i_jobs,
    input  cw_soft_t     [    NUM_CW-1:0]      i_cw_soft,
    input  logic                               i_pass_valid,
    output logic                               o_pass_ready_next,
    input  pass_cmd_t                          i_pass,
    output logic                               o_start_rd_valid,
    output cw_t                                o_start_rd_cw,
    input  cw_start_t                          i_start_rd_data,
    output frame_id_t                          o_frame,
    input  logic                               i_frame_known,
    input  ring_addr_t                         i_frame_base,
    input  logic         [ NUM_SLOTS-1:0][2:0] i_slot_layers,
    input  slot_mark_t   [ NUM_SLOTS-1:0]      i_slot_marks,
    input  slot_mark_t   [ NUM_SLOTS-1:0]      i_next_slot_marks,
    input  slot_record_t [ NUM_SLOTS-1:0]      i_slot_records,
    input  logic                               i_sweep_busy,
    input  logic                               i_room,
    input  logic                               i_owner_wr_valid,
    input  slot_t                              i_owner_wr_slot,
    output logic                               o_step,
    output logic                               o_hold,
    output logic                               o_owner_rd_valid,
    output slot_t                              o_owner_rd_slot,
    output sc_t                                o_owner_rd_sc,
    input  owner_word_t                        i_owner_rd_data,
    output logic                               o_soft_rd_valid_next,
    output slot_t                              o_soft_rd_slot,
    output sc_t                                o_soft_rd_sc,
    output logic         [NUM_LAYERS-1:0]      o_soft_rd_version,
    input  soft_value_t  [NUM_LAYERS-1:0]      i_soft_rd_data,
    output soft_value_t  [NUM_LAYERS-1:0]      o_prior,
    output logic                               o_ring_rd_claim_next,
    output logic                               o_ring_rd_valid_next,
    output slot_t                              o_ring_rd_slot_next,
    output sc_t                                o_ring_rd_sc_next,
    output ring_addr_t                         o_ring_rd_entry_next,
    output logic                               o_half_valid,
    output logic                               o_half,
    output logic         [           2:0]      o_half_layers,
    output det_route_t   [ LLR_LANES-1:0]      o_half_routes,
    output logic                               o_pass_done_valid_next,
    output pass_cmd_t                          o_pass_done
);

  localparam logic [RING_W:0] RING_SIZE = (RING_W + 1)'(RING_ENTRIES);
  localparam soft_value_t ZERO_PRIOR = '{variance: SOFT_VAR_ONE, im: '0, re: '0};

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_LOAD,
    STATE_BASE,
    STATE_WALK
  } state_e;

  typedef logic [COLUMN_W-1:0] column_t;
  typedef logic [LAYER_W-1:0] rank_t;

  // one walked subcarrier on its way through the read pipeline
  typedef struct packed {
    slot_t                       slot;
    sequence_t                   number;
    logic                        rewritten;
    sc_t                         sc;
    ring_addr_t                  entry;
    logic [2:0]                  layers;
    logic                        priors;
    logic                        last;
    det_route_t [NUM_LAYERS-1:0] routes;
  } step_t;

  state_e state_r;
  pass_cmd_t cmd_r;
  frame_id_t frame_r;
  logic [NUM_LAYERS-1:0] layer_mask_r;
  logic [1:0] last_range_r;
  sc_range_t [NUM_RANGES-1:0] ranges_r;
  logic [3:0] bits_r;
  column_t columns_r;
  slot_t slot_r;
  sc_t sc_r;
  logic [1:0] range_r;
  logic first_r;
  logic [LAYER_W-1:0] start_layer_r;
  column_t column_r;
  logic [2:0] layers_r;
  logic [NUM_LAYERS-1:0] mask_r;
  ring_addr_t base_r;
  sequence_t sequence_r;
  logic rewritten_r;
  slot_record_t start_record;
  logic step_stale;
  logic read_stale;
  logic read_holds;
  logic read_holds_r;

  logic accept;
  logic step;
  logic ready_next;
  logic ready_r;

  assign accept = i_pass_valid && ready_r;

  // start record read, one cycle
  assign o_start_rd_valid = accept;
  assign o_start_rd_cw = i_pass.cw;
  assign o_frame = frame_r;

  // range that holds the start subcarrier
  logic [1:0] start_range;
  logic start_found;

  always_comb begin
    start_range = '0;
    start_found = 1'b0;
    for (int range = NUM_RANGES - 1; range >= 0; range--) begin
      if (2'(range) <= last_range_r && i_start_rd_data.sc >= ranges_r[range].first &&
          i_start_rd_data.sc <= ranges_r[range].last) begin
        start_range = 2'(range);
        start_found = 1'b1;
      end
    end
  end

  // resource elements of the current subcarrier
  logic [NUM_LAYERS-1:0] available;
  column_t remaining;
  rank_t [NUM_LAYERS-1:0] rank;
  logic [NUM_LAYERS-1:0] take;
  logic [2:0] take_count;
  column_t column_next;
  logic final_step;
  det_route_t [NUM_LAYERS-1:0] routes;

  always_comb begin
    available  = mask_r & (first_r ? 4'hF << start_layer_r : 4'hF);
    remaining  = columns_r - column_r;
    take_count = '0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      rank[layer] = take_count[LAYER_W-1:0];
      take[layer] = available[layer] && column_t'(take_count) < remaining;
      if (take[layer]) begin
        take_count = take_count + 1'b1;
      end
    end
    column_next = column_r + column_t'(take_count);
    final_step  = column_next >= columns_r;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      routes[layer] = '0;
      if (take[layer]) begin
        routes[layer].valid = 1'b1;
        routes[layer].cw = cmd_r.cw;
        routes[layer].job = cmd_r.job;
        routes[layer].extra = 1'b1;
        routes[layer].bits = bits_r;
        routes[layer].column = column_r + column_t'(rank[layer]);
        routes[layer].columns = columns_r;
        routes[layer].last = column_r + column_t'(rank[layer]) == columns_r - 1'b1;
      end
    end
  end

  // next subcarrier through the ranges, then the next ring slot
  logic range_end;
  logic symbol_end;
  logic [1:0] range_next;

  assign range_end  = sc_r == ranges_r[range_r].last;
  assign symbol_end = range_end && range_r == last_range_r;
  assign range_next = symbol_end ? '0 : range_r + 1'b1;

  logic [RING_W:0] entry_sum;
  ring_addr_t entry;

  assign entry_sum = (RING_W + 1)'(base_r) + (RING_W + 1)'(sc_r);
  assign entry = (entry_sum >= RING_SIZE) ? RING_W'(entry_sum - RING_SIZE) : RING_W'(entry_sum);

  // the sweep keeps priority, and a step leaves two cycles for the datapath
  logic step_r;
  logic owner_write_hit;

  // each owner-map slot is a single-port RAM, so the step waits out the sweep's write to its slot
  assign owner_write_hit = i_owner_wr_valid && i_owner_wr_slot == slot_r;
  assign step = state_r == STATE_WALK && !i_sweep_busy && i_room && !step_r && !owner_write_hit;
  assign o_step = step;

  // The ready is formed a cycle ahead from the next state, and the detector registers its own
  // copy for the port.
  assign ready_next = (state_r == STATE_IDLE && !accept) ||
      (state_r == STATE_WALK && step && final_step);
  assign o_pass_ready_next = ready_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b1;
    end else begin
      ready_r <= ready_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      step_r  <= 1'b0;
    end else begin
      step_r <= step;
      case (state_r)
        STATE_IDLE: begin
          if (accept) begin
            state_r <= STATE_LOAD;
          end
        end
        STATE_LOAD: begin
          state_r <= STATE_BASE;
        end
        STATE_BASE: begin
          state_r <= STATE_WALK;
        end
        default: begin
          if (step && final_step) begin
            state_r <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      cmd_r <= i_pass;
      frame_r <= i_jobs[i_pass.job].frame_id;
      layer_mask_r <= i_jobs[i_pass.job].layer_mask;
      last_range_r <= i_jobs[i_pass.job].last_range;
      ranges_r <= i_jobs[i_pass.job].ranges;
      bits_r <= bits_per_symbol(i_jobs[i_pass.job].modulation);
      columns_r <= i_jobs[i_pass.job].columns;
    end
    if (state_r == STATE_LOAD) begin
      slot_r <= i_start_rd_data.slot;
      sc_r <= i_start_rd_data.sc;
      range_r <= start_range;
      first_r <= 1'b1;
      start_layer_r <= i_start_rd_data.layer;
      column_r <= '0;
      layers_r <= i_slot_layers[i_start_rd_data.slot];
      sequence_r <= start_record.number;
    end
    if (state_r == STATE_BASE) begin
      base_r <= i_frame_base;
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        mask_r[layer] <= layer_mask_r[layer] && 3'(layer) < layers_r;
      end
    end
    if (step) begin
      first_r <= 1'b0;
      column_r <= column_next;
      sc_r <= range_end ? ranges_r[range_next].first : sc_r + 1'b1;
      range_r <= range_end ? range_next : range_r;
      slot_r <= symbol_end ? slot_r + 1'b1 : slot_r;
      sequence_r <= symbol_end ? sequence_r + 1'b1 : sequence_r;
    end
  end

  // read pipeline: owner map in cycle c, state lookup in c + 1, soft store in c + 2
  logic [3:1] stage_valid_r;
  step_t [3:1] stage_r;
  logic [NUM_LAYERS-1:0] use_r;
  logic [NUM_LAYERS-1:0] version_r;
  logic [SOFT_RD_LATENCY-1:0][NUM_LAYERS-1:0] use_wait_r;
  logic [2:1] stage_last_r;
  pass_cmd_t done_cmd_r;

  assign o_owner_rd_valid = step;
  assign o_owner_rd_slot = slot_r;
  assign o_owner_rd_sc = sc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_last_r  <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[2:1], step};
      stage_last_r  <= {stage_last_r[1], step && final_step};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r[1] <= '{
        slot: slot_r,
        number: sequence_r,
        rewritten: step_stale,
        sc: sc_r,
        entry: entry,
        layers: layers_r,
        priors: cmd_r.pass != '0,
        last: final_step,
        routes: routes
    };
    stage_r[2] <= stage_r[1];
    stage_r[3] <= stage_r[2];
    stage_r[3].rewritten <= read_stale;
    if (step && final_step) begin
      done_cmd_r <= cmd_r;
    end
  end

  // owner state and version, registered
  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      use_r[layer] <= stage_r[1].priors && i_owner_rd_data[layer].owned &&
          i_cw_soft[i_owner_rd_data[layer].cw].state == SOFT_PUBLISHED &&
          3'(layer) < stage_r[1].layers;
      version_r[layer] <= i_cw_soft[i_owner_rd_data[layer].cw].version;
    end
    use_wait_r <= {use_wait_r[SOFT_RD_LATENCY-2:0], use_r};
  end

  // Data-slot guard. A step is checked as it is taken and again for its ring read, and a pass
  // that has failed once reads the ring no more. The read's check is made a cycle early on the
  // marks that the registered copy takes next, so the read leaves a register and sees exactly the
  // marks of its own cycle. rewritten_r cannot change in between, because steps are two cycles apart.
  assign start_record = i_slot_records[i_start_rd_data.slot];
  assign step_stale = rewritten_r || !mark_holds(i_slot_marks[slot_r], sequence_r);
  assign read_holds = !stage_r[1].rewritten && !rewritten_r &&
      mark_holds(i_next_slot_marks[stage_r[1].slot], stage_r[1].number);
  assign read_stale = !read_holds_r;

  always_ff @(posedge i_clk) begin
    read_holds_r <= read_holds;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rewritten_r <= 1'b0;
    end else if (state_r == STATE_LOAD) begin
      rewritten_r <= start_record.frame_id != frame_r ||
          start_record.symbol != i_start_rd_data.symbol;
    end else if (stage_valid_r[2] && read_stale) begin
      rewritten_r <= 1'b1;
    end
  end

  // soft-store and ring reads in the same cycle, so that their data arrive together
  assign o_soft_rd_valid_next = stage_valid_r[1] && stage_r[1].priors;
  assign o_soft_rd_slot = stage_r[2].slot;
  assign o_soft_rd_sc = stage_r[2].sc;
  assign o_soft_rd_version = version_r & use_r;

  // ring read of the next cycle, registered by the detector
  assign o_ring_rd_claim_next = stage_valid_r[1];
  assign o_ring_rd_valid_next = stage_valid_r[1] && read_holds;
  assign o_ring_rd_slot_next = stage_r[1].slot;
  assign o_ring_rd_sc_next = stage_r[1].sc;
  assign o_ring_rd_entry_next = stage_r[1].entry;

  // layers 0 and 1 with the reads, layers 2 and 3 in the next cycle
  assign o_half_valid = stage_valid_r[2] || stage_valid_r[3];
  assign o_half = stage_valid_r[3];
  assign o_half_layers = stage_valid_r[3] ? stage_r[3].layers : stage_r[2].layers;
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      if (stage_valid_r[3]) begin
        o_half_routes[lane] = stage_r[3].routes[LLR_LANES+lane];
        o_half_routes[lane].rewritten = stage_r[3].routes[LLR_LANES+lane].valid &&
            stage_r[3].rewritten;
      end else begin
        o_half_routes[lane] = stage_r[2].routes[lane];
        o_half_routes[lane].rewritten = stage_r[2].routes[lane].valid && read_stale;
      end
    end
  end

  // Priors arrive with the ring data, zero prior for every layer without a published owner. The
  // return and the done report count from the step's read cycle, whether or not it read.
  logic [SOFT_RD_LATENCY-2:0] data_wait_r;
  logic data_valid_r;
  logic [SOFT_RD_LATENCY-2:0] done_wait_r;
  pass_cmd_t [SOFT_RD_LATENCY-2:0] done_wait_cmd_r;
  logic done_valid_r;
  pass_cmd_t done_report_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_wait_r <= '0;
      data_valid_r <= 1'b0;
      done_wait_r <= '0;
      done_valid_r <= 1'b0;
    end else begin
      data_wait_r[0] <= stage_valid_r[2];
      done_wait_r[0] <= stage_valid_r[2] && stage_last_r[2];
      for (int stage = 1; stage < SOFT_RD_LATENCY - 1; stage++) begin
        data_wait_r[stage] <= data_wait_r[stage-1];
        done_wait_r[stage] <= done_wait_r[stage-1];
      end
      data_valid_r <= data_wait_r[SOFT_RD_LATENCY-2];
      done_valid_r <= done_wait_r[SOFT_RD_LATENCY-2];
    end
  end

  // the next pass can take its last step before this one's report, so the command travels along
  always_ff @(posedge i_clk) begin
    done_wait_cmd_r[0] <= done_cmd_r;
    for (int stage = 1; stage < SOFT_RD_LATENCY - 1; stage++) begin
      done_wait_cmd_r[stage] <= done_wait_cmd_r[stage-1];
    end
    done_report_r <= done_wait_cmd_r[SOFT_RD_LATENCY-2];
  end

  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      o_prior[layer] = (data_valid_r && use_wait_r[SOFT_RD_LATENCY-1][layer]) ?
          i_soft_rd_data[layer] : ZERO_PRIOR;
    end
  end

  assign o_hold = stage_valid_r[1] || stage_valid_r[2];
  assign o_pass_done_valid_next = done_wait_r[SOFT_RD_LATENCY-2];
  assign o_pass_done = done_report_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == STATE_LOAD |-> start_found);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == STATE_BASE |-> i_frame_known);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_jobs[i_pass.job].columns != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> take != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |=> !step);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_valid && !ready_r |=> i_pass_valid && $stable(
      i_pass
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r == (state_r == STATE_IDLE));

  // data-slot guard: no ring read of a slot under write or rewritten, none after a failure
  logic ring_read;

  assign ring_read = stage_valid_r[2] && !read_stale;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_read |-> !i_slot_marks[stage_r[2].slot].writing &&
      i_slot_marks[stage_r[2].slot].number == stage_r[2].number);

`ifndef SYNTHESIS
  // once a read has been held back, the pass reads the ring no more before its done report
  logic held_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_back_r <= 1'b0;
    end else if (done_valid_r) begin
      held_back_r <= 1'b0;
    end else if (stage_valid_r[2] && !ring_read) begin
      held_back_r <= 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_back_r |-> !ring_read);
`endif

  // every layer of the pass must be owned by its codeword in the sweep's owner map
  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_owner_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_valid_r[1] && stage_r[1].routes[layer].valid && !stage_r[1].rewritten |->
        i_owner_rd_data[layer].owned && i_owner_rd_data[layer].cw == stage_r[1].routes[layer].cw);
  end

endmodule
