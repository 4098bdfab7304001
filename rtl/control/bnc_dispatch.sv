module bnc_dispatch
  import bnc_pkg::*;
  import bnc_control_pkg::*;
#(
    parameter int CODEWORDS = NUM_CW
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic        [NUM_JOBS-1:0]                   i_candidate,
    input  cycle_t      [NUM_JOBS-1:0]                   i_deadline,
    input  logic        [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] i_next,
    input  cw_t         [NUM_JOBS-1:0]                   i_cw_base,
    input  user_t       [NUM_JOBS-1:0]                   i_user,
    input  logic        [NUM_JOBS-1:0][      CODE_W-1:0] i_code,
    input  modulation_e [NUM_JOBS-1:0]                   i_modulation,
    input  logic                                         i_admit,
    input  job_t                                         i_admit_slot,
    input  job_param_t                                   i_admit_param,
    input  logic                                         i_mark,
    input  cw_t                                          i_mark_cw,
    input  logic                                         i_mark_dropped,
    input  logic                                         i_queue_push,
    input  cw_t                                          i_queue_cw,
    input  job_t                                         i_queue_job,
    input  logic        [         3:0]                   i_queue_pass,
    input  logic        [NUM_JOBS-1:0]                   i_release_due,
    output logic                                         o_queue_taken,
    output job_t                                         o_queue_taken_job,
    output logic        [NUM_JOBS-1:0]                   o_reserve,
    output logic        [NUM_JOBS-1:0]                   o_skip,
    output logic                                         o_decode_valid,
    output logic                                         o_decode_valid_nxt,
    input  logic                                         i_decode_ready,
    output decode_cmd_t                                  o_decode,
    input  logic                                         i_result_take,
    input  logic                                         i_result_engine
);

  localparam int ENGINE_LOAD_W = 8;
  localparam int OFFSET_W = 18;
  localparam int QUEUE_DEPTH = 4;

  typedef struct packed {
    cw_t        cw;
    job_t       job;
    logic [3:0] pass;
  } queue_entry_t;

  typedef enum logic [1:0] {
    DISPATCH_IDLE,
    DISPATCH_READ,
    DISPATCH_ADDRESS,
    DISPATCH_OFFER
  } dispatch_state_e;

  localparam int INDEX_W = $clog2(CODEWORDS);
  localparam cw_t CW_MASK = cw_t'(CODEWORDS - 1);

  typedef logic [INDEX_W-1:0] index_t;

  logic [CODEWORDS-1:0] dropped_r;
  logic select_valid;
  job_t select_job;
  cw_t select_cw;
  dispatch_state_e state_r;
  job_t job_r;
  logic [NUM_CW_JOB_W-1:0] number_r;
  cw_t cw_r;
  job_param_t param_read;
  job_param_t param_r;
  logic [OFFSET_W-1:0] out_offset_r;
  logic [OFFSET_W-1:0] harq_offset_r;
  logic decode_valid_r;
  logic decode_valid_nxt;
  decode_cmd_t decode_r;
  logic decode_queue_r;
  logic [NUM_ENGINES-1:0][ENGINE_LOAD_W-1:0] engine_load_r;
  logic engine_toggle_r;
  logic engine_choice;
  logic queue_ready;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic queue_valid;
  queue_entry_t queue_head;
  logic queue_take;
  logic from_queue_r;
  logic [3:0] pass_r;
  job_t read_job;

  // codewords whose LLRs were dropped are passed over, one per cycle
  always_ff @(posedge i_clk) begin
    if (i_mark) begin
      dropped_r[index_t'(i_mark_cw)] <= i_mark_dropped;
    end
  end

  bnc_edf_select #(
      .ENTRIES(NUM_JOBS)
  ) u_edf_select (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_candidate),
      .i_deadline(i_deadline),
      .o_valid   (select_valid),
      .o_index   (select_job)
  );

  // The choice is a few cycles old, so the job is checked again here.
  assign select_cw = (i_cw_base[select_job] + CW_W'(i_next[select_job])) & CW_MASK;

  always_comb begin
    o_reserve = '0;
    o_skip = '0;
    if (state_r == DISPATCH_IDLE && select_valid && i_candidate[select_job]) begin
      if (dropped_r[index_t'(select_cw)]) begin
        o_skip[select_job] = 1'b1;
      end else begin
        o_reserve[select_job] = 1'b1;
      end
    end
  end

  // Per-codeword passes wait behind every first pass that is ready, so an
  // extra pass never overtakes a first-pass decode.
  bnc_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_queue_push),
      .o_push_ready(queue_ready),
      .i_push_data ({i_queue_cw, i_queue_job, i_queue_pass}),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_take),
      .o_pop_data  (queue_head),
      .o_count     (queue_count)
  );

  assign queue_take = state_r == DISPATCH_IDLE && queue_valid && i_candidate == '0;
  assign read_job   = queue_take ? queue_head.job : select_job;

  bnc_ram_1r1w #(
      .DEPTH(NUM_JOBS),
      .WIDTH($bits(job_param_t))
  ) u_params (
      .i_clk  (i_clk),
      .i_we   (i_admit),
      .i_waddr(i_admit_slot),
      .i_wdata(i_admit_param),
      .i_re   (state_r == DISPATCH_IDLE),
      .i_raddr(read_job),
      .o_rdata(param_read)
  );

  // the less loaded engine, alternating on a tie
  assign engine_choice = (engine_load_r[1] < engine_load_r[0]) ||
      (engine_load_r[1] == engine_load_r[0] && engine_toggle_r);

  always_comb begin
    decode_valid_nxt = decode_valid_r;
    if (state_r == DISPATCH_ADDRESS) begin
      decode_valid_nxt = 1'b1;
    end else if (state_r == DISPATCH_OFFER && i_decode_ready) begin
      decode_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DISPATCH_IDLE;
      decode_valid_r <= 1'b0;
      engine_load_r <= '0;
      engine_toggle_r <= 1'b0;
    end else begin
      decode_valid_r <= decode_valid_nxt;
      case (state_r)
        DISPATCH_IDLE: begin
          if (o_reserve != '0 || queue_take) begin
            state_r <= DISPATCH_READ;
          end
        end
        DISPATCH_READ: state_r <= DISPATCH_ADDRESS;
        DISPATCH_ADDRESS: begin
          state_r <= DISPATCH_OFFER;
          engine_toggle_r <= !engine_toggle_r;
        end
        default: begin
          if (i_decode_ready) begin
            state_r <= DISPATCH_IDLE;
          end
        end
      endcase
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        engine_load_r[engine] <= engine_load_r[engine] +
            ENGINE_LOAD_W'(decode_valid_r && i_decode_ready && decode_r.engine == 1'(engine)) -
            ENGINE_LOAD_W'(i_result_take && i_result_engine == 1'(engine));
      end
    end
  end

  // command, with the codeword's own buffer addresses
  always_ff @(posedge i_clk) begin
    if (state_r == DISPATCH_IDLE && o_reserve != '0) begin
      job_r <= select_job;
      number_r <= i_next[select_job];
      cw_r <= select_cw;
      pass_r <= '0;
      from_queue_r <= 1'b0;
    end else if (queue_take) begin
      job_r <= queue_head.job;
      number_r <= NUM_CW_JOB_W'((queue_head.cw - i_cw_base[queue_head.job]) & CW_MASK);
      cw_r <= queue_head.cw;
      pass_r <= queue_head.pass;
      from_queue_r <= 1'b1;
    end
    if (state_r == DISPATCH_READ) begin
      param_r <= param_read;
      out_offset_r <= OFFSET_W'(number_r) * OFFSET_W'(param_read.out_beats);
      harq_offset_r <= OFFSET_W'(number_r) * OFFSET_W'(param_read.harq_beats);
    end
    if (state_r == DISPATCH_ADDRESS) begin
      decode_r.cw <= cw_r;
      decode_r.job <= job_r;
      decode_r.user <= i_user[job_r];
      decode_r.engine <= engine_choice;
      decode_r.code <= i_code[job_r];
      decode_r.rv <= param_r.rv;
      decode_r.e_len <= param_r.e_len;
      decode_r.bits <= bits_per_symbol(i_modulation[job_r]);
      decode_r.pass <= pass_r;
      decode_r.harq_combine <= !param_r.new_data;
      decode_r.harq_in_addr <= param_r.harq_in_addr + addr_t'({harq_offset_r, 4'b0});
      decode_r.harq_out_addr <= param_r.harq_out_addr + addr_t'({harq_offset_r, 4'b0});
      decode_r.out_addr <= param_r.out_addr + addr_t'({out_offset_r, 4'b0});
      decode_r.publish <= !i_release_due[job_r];
      decode_queue_r <= from_queue_r;
    end
  end

  assign o_decode_valid = decode_valid_r;
  assign o_decode_valid_nxt = decode_valid_nxt;
  assign o_queue_taken = decode_valid_r && i_decode_ready && decode_queue_r;
  assign o_queue_taken_job = decode_r.job;
  assign o_decode = decode_r;

  logic unused_param;

  assign unused_param = ^{param_r.out_beats, param_r.harq_beats, queue_count};

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_reserve | o_skip));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_push |-> queue_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decode_valid && !i_decode_ready |=> o_decode_valid && $stable(
      o_decode
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_take |-> engine_load_r[i_result_engine] != '0);

endmodule
