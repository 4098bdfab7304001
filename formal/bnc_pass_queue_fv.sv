module bnc_pass_queue_fv
  import bnc_pkg::*;
  import bnc_control_pkg::*;
#(
    parameter int CODEWORDS = 4
) (
    input logic                                        i_clk,
    input logic       [NUM_JOBS-1:0]                   i_candidate,
    input cycle_t     [NUM_JOBS-1:0]                   i_deadline,
    input logic       [NUM_JOBS-1:0][NUM_CW_JOB_W-1:0] i_next,
    input cw_t        [NUM_JOBS-1:0]                   i_cw_base,
    input logic                                        i_admit,
    input job_t                                        i_admit_slot,
    input job_param_t                                  i_admit_param,
    input logic                                        i_mark,
    input cw_t                                         i_mark_cw,
    input logic                                        i_mark_dropped,
    input logic                                        i_queue_push,
    input cw_t                                         i_queue_cw,
    input job_t                                        i_queue_job,
    input logic       [         3:0]                   i_queue_pass,
    input logic       [NUM_JOBS-1:0]                   i_release_due,
    input logic                                        i_decode_ready,
    input logic                                        i_result_take,
    input logic                                        i_result_engine,
    input logic                                        i_track
);

  localparam int QUEUE_DEPTH = 4;
  localparam int PENDING_W = 4;
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_OFFER = 2'd3;
  localparam logic [2:0] FULL = 3'd4;
  localparam logic [3:0] PENDING_MAX = 4'd5;

  typedef logic [PENDING_W-1:0] pending_t;

  typedef struct packed {
    cw_t        cw;
    job_t       job;
    logic [3:0] pass;
  } entry_t;

  logic rst_n;
  logic queue_push;
  logic queue_taken;
  job_t queue_taken_job;
  logic decode_valid;
  decode_cmd_t decode;
  logic result_take;

  bnc_dispatch #(
      .CODEWORDS(CODEWORDS)
  ) u_dispatch (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_candidate      (i_candidate),
      .i_deadline       (i_deadline),
      .i_next           (i_next),
      .i_cw_base        (i_cw_base),
      .i_user           ('0),
      .i_code           ('0),
      .i_modulation     ('{default: MOD_QPSK}),
      .i_admit          (i_admit),
      .i_admit_slot     (i_admit_slot),
      .i_admit_param    (i_admit_param),
      .i_mark           (i_mark),
      .i_mark_cw        (i_mark_cw),
      .i_mark_dropped   (i_mark_dropped),
      .i_queue_push     (queue_push),
      .i_queue_cw       (i_queue_cw),
      .i_queue_job      (i_queue_job),
      .i_queue_pass     (i_queue_pass),
      .i_release_due    (i_release_due),
      .o_queue_taken    (queue_taken),
      .o_queue_taken_job(queue_taken_job),
      .o_reserve        (),
      .o_skip           (),
      .o_decode_valid   (decode_valid),
      .i_decode_ready   (i_decode_ready),
      .o_decode         (decode),
      .i_result_take    (result_take),
      .i_result_engine  (i_result_engine)
  );

  // The proof connects these to the dispatcher's and queue's registers after
  // flattening, because the RTL is read apart from this module.
  logic [1:0] state;
  logic decode_valid_reg;
  logic from_queue;
  logic decode_queue;
  logic queue_ready;
  job_t held_job;
  cw_t held_cw;
  logic [3:0] held_pass;
  logic [2:0] count;
  logic push_ready_reg;
  logic pop_valid_reg;
  logic [1:0] write_pointer;
  logic [1:0] read_pointer;
  entry_t storage_0;
  entry_t storage_1;
  entry_t storage_2;
  entry_t storage_3;
  entry_t tracked_slot;

`ifndef FORMAL_PROBES
  assign state            = u_dispatch.state_r;
  assign decode_valid_reg = u_dispatch.decode_valid_r;
  assign from_queue       = u_dispatch.from_queue_r;
  assign decode_queue     = u_dispatch.decode_queue_r;
  assign queue_ready      = u_dispatch.queue_ready;
  assign held_job         = u_dispatch.job_r;
  assign held_cw          = u_dispatch.cw_r;
  assign held_pass        = u_dispatch.pass_r;
  assign count            = u_dispatch.u_queue.count_r;
  assign push_ready_reg   = u_dispatch.u_queue.push_ready_r;
  assign pop_valid_reg    = u_dispatch.u_queue.pop_valid_r;
  assign write_pointer    = u_dispatch.u_queue.g_registers.write_pointer_r;
  assign read_pointer     = u_dispatch.u_queue.g_registers.read_pointer_r;
  assign storage_0        = u_dispatch.u_queue.g_registers.storage[0];
  assign storage_1        = u_dispatch.u_queue.g_registers.storage[1];
  assign storage_2        = u_dispatch.u_queue.g_registers.storage[2];
  assign storage_3        = u_dispatch.u_queue.g_registers.storage[3];
`endif

  // reset in the first cycle only
  logic reset_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_done_r <= 1'b1;
  end

  assign rst_n = reset_done_r;

  // per-codeword passes only while the queue has room
  assign queue_push = i_queue_push && queue_ready;

  // results only for commands taken on that engine
  logic [1:0][PENDING_W-1:0] load_r;

  assign result_take = i_result_take && load_r[i_result_engine] != '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      load_r <= '0;
    end else begin
      for (int engine = 0; engine < 2; engine++) begin
        load_r[engine] <= load_r[engine] +
            PENDING_W'(decode_valid && i_decode_ready && decode.engine == 1'(engine)) -
            PENDING_W'(result_take && i_result_engine == 1'(engine));
      end
    end
  end

  // entries pushed and not yet taken as a decode command, and one tracked
  // entry with the number of entries ahead of it
  pending_t pending_r;
  logic tracking_r;
  logic out_r;
  pending_t ahead_r;
  entry_t tracked_r;
  logic holds;
  logic tracked_next;
  pending_t position;

  assign holds = state != STATE_IDLE && from_queue;
  assign tracked_next = tracking_r && !out_r && ahead_r == '0;
  assign position = ahead_r - pending_t'(holds);

  always_comb begin
    case (read_pointer + 2'(position))
      2'd0: tracked_slot = storage_0;
      2'd1: tracked_slot = storage_1;
      2'd2: tracked_slot = storage_2;
      default: tracked_slot = storage_3;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r <= '0;
      tracking_r <= 1'b0;
      out_r <= 1'b0;
      ahead_r <= '0;
      tracked_r <= '0;
    end else begin
      pending_r <= pending_r + pending_t'(queue_push) - pending_t'(queue_taken);
      if (queue_push && i_track && (!tracking_r || out_r)) begin
        tracking_r <= 1'b1;
        out_r <= 1'b0;
        ahead_r <= pending_r - pending_t'(queue_taken);
        tracked_r <= '{cw: i_queue_cw, job: i_queue_job, pass: i_queue_pass};
      end else if (tracking_r && !out_r && queue_taken) begin
        if (ahead_r == '0) begin
          out_r <= 1'b1;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
  end

  // properties, in the form the proof takes
  always_comb begin
    if (rst_n) begin
      // no command from the queue without an entry for it
      assert (!queue_taken || pending_r != '0);
      // every entry not yet taken is in the queue or held by the dispatcher
      assert (pending_r == pending_t'(count) + pending_t'(holds));
      // entries leave in order and unchanged
      assert (!(queue_taken && tracked_next) || (decode.cw == tracked_r.cw &&
          decode.job == tracked_r.job && decode.pass == tracked_r.pass));
    end
  end

  // strengthening invariants
  always_comb begin
    if (rst_n) begin
      assert (count <= FULL);
      assert (push_ready_reg == (count != FULL));
      assert (pop_valid_reg == (count != '0));
      assert (2'(count) == write_pointer - read_pointer);
      assert (decode_valid_reg == (state == STATE_OFFER));
      assert (state != STATE_OFFER || decode_queue == from_queue);
      assert (!tracking_r || out_r || ahead_r < pending_r);
      assert (!(tracked_next && holds) || (held_cw == tracked_r.cw &&
          held_job == tracked_r.job && held_pass == tracked_r.pass));
      assert (!(tracked_next && holds && state == STATE_OFFER) || (decode.cw == tracked_r.cw &&
          decode.job == tracked_r.job && decode.pass == tracked_r.pass));
      assert (!(tracking_r && !out_r && !(holds && ahead_r == '0)) || tracked_slot == tracked_r);
    end
  end

`ifndef FORMAL_PROBES
  // the same properties as sequences
  assert property (@(posedge i_clk) disable iff (!rst_n) queue_taken |-> pending_r != '0);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      pending_r == pending_t'(count) + pending_t'(holds));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      queue_taken && tracked_next |-> decode.cw == tracked_r.cw && decode.job == tracked_r.job &&
      decode.pass == tracked_r.pass);
`endif

  cover property (@(posedge i_clk) disable iff (!rst_n)
      queue_taken && tracked_next && pending_r == PENDING_MAX);

endmodule
