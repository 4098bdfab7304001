module bnc_slot_monitor
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input frame_event_t                i_event,
    input logic                        i_store_valid,
    input slot_t                       i_store_slot,
    input logic                        i_sym_rd_valid,
    input slot_t                       i_sym_rd_slot,
    input logic                        i_soft_rd_valid,
    input logic                        i_pass_valid,
    input logic                        i_pass_ready,
    input pass_cmd_t                   i_pass,
    input logic                        i_pass_done_valid,
    input job_alloc_t [NUM_JOBS-1:0]   i_jobs,
    input logic                        i_det_valid,
    input logic                        i_det_ready,
    input det_beat_t                   i_det_data
);

  // what each ring slot holds, from the ingress writes and the symbol events alone
  logic [NUM_SLOTS-1:0] writing_r;
  logic [NUM_SLOTS-1:0] held_r;
  frame_id_t [NUM_SLOTS-1:0] held_frame_r;
  logic stored_r;
  slot_t stored_slot_r;

  logic new_symbol;

  assign new_symbol = i_store_valid && (!stored_r || i_store_slot != stored_slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writing_r <= '0;
      held_r <= '0;
      stored_r <= 1'b0;
    end else begin
      if (i_store_valid) begin
        stored_r <= 1'b1;
        stored_slot_r <= i_store_slot;
      end
      if (new_symbol) begin
        writing_r[i_store_slot] <= 1'b1;
        held_r[i_store_slot] <= 1'b0;
      end
      if (i_event.valid && i_event.kind == EVENT_SYMBOL_DONE) begin
        writing_r[i_event.slot] <= 1'b0;
        held_r[i_event.slot] <= 1'b1;
        held_frame_r[i_event.slot] <= i_event.cfg.frame_id;
      end
    end
  end

  // a pass can be accepted while the previous one's last reads return, so the reads belong to the
  // oldest pass without its done report
  localparam int PASS_DEPTH = 4;

  frame_id_t pass_frame_q[$];
  logic [3:0] pass_number_q[$];
  logic walking;
  frame_id_t pass_frame;
  logic [3:0] pass_number;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_frame_q.delete();
      pass_number_q.delete();
    end else begin
      if (i_pass_done_valid && pass_frame_q.size() > 0) begin
        void'(pass_frame_q.pop_front());
        void'(pass_number_q.pop_front());
      end
      if (i_pass_valid && i_pass_ready) begin
        pass_frame_q.push_back(i_jobs[i_pass.job].frame_id);
        pass_number_q.push_back(i_pass.pass);
      end
    end
  end

  // The done report comes with the data of the pass's last read, SOFT_RD_LATENCY cycles after
  // it, so a read in the cycle of a report is already the next pass's.
  always_comb begin
    walking = pass_frame_q.size() > 0;
    pass_frame = walking ? pass_frame_q[0] : '0;
    pass_number = walking ? pass_number_q[0] : '0;
    if (i_pass_done_valid && pass_frame_q.size() > 1) begin
      pass_frame  = pass_frame_q[1];
      pass_number = pass_number_q[1];
    end
  end

  // a ring read in the cycle of a soft-store read is a step of a pass numbered 1 or more
  logic pass_read;
  logic pass_read_wrong;

  assign pass_read = i_sym_rd_valid && i_soft_rd_valid;
  assign pass_read_wrong = !held_r[i_sym_rd_slot] || held_frame_r[i_sym_rd_slot] != pass_frame;

  // closest approach of a pass read to the rewrite of its slot
  longint cycle = 0;
  longint last_pass_read[NUM_SLOTS];
  longint closest = -1;
  int pass_reads = 0;
  int sweep_reads = 0;
  int rewritten_lanes = 0;
  logic guard_fired;

  always_comb begin
    guard_fired = 1'b0;
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      guard_fired |= i_det_valid && i_det_ready && i_det_data[lane].valid && i_det_data[lane].rewritten;
    end
  end

  always_ff @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) last_pass_read[slot] <= -1;
    end else begin
      if (pass_read) begin
        pass_reads <= pass_reads + 1;
        last_pass_read[i_sym_rd_slot] <= cycle;
      end else if (i_sym_rd_valid) begin
        sweep_reads <= sweep_reads + 1;
      end
      if (guard_fired) begin
        rewritten_lanes <= rewritten_lanes + 1;
      end
      if (new_symbol && last_pass_read[i_store_slot] >= 0) begin
        if (closest < 0 || cycle - last_pass_read[i_store_slot] < closest) begin
          closest <= cycle - last_pass_read[i_store_slot];
        end
        last_pass_read[i_store_slot] <= -1;
      end
    end
  end

  final begin
    $display(
        "slot monitor: %0d pass ring reads, %0d other ring reads, closest pass read %0d cycles before its slot's rewrite, %0d rewritten beats",
        pass_reads, sweep_reads, closest, rewritten_lanes);
  end

  // assertions
  a_slot_read_under_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sym_rd_valid |-> !writing_r[i_sym_rd_slot])
  else $error("ring read of slot %0d while the ingress writes a new symbol to it", i_sym_rd_slot);

  a_slot_pass_read_rewritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_read |-> !pass_read_wrong)
  else
    $error(
        "pass %0d of frame %0d reads slot %0d, which holds %s",
        pass_number,
        pass_frame,
        i_sym_rd_slot,
        held_r[i_sym_rd_slot] ? $sformatf("frame %0d", held_frame_r[i_sym_rd_slot]) : "no complete symbol"
    );

  // the admission bound keeps every read ahead of the rewrite, so the guard never acts
  a_slot_guard_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !guard_fired)
  else $error("detector beat with a rewritten lane");

  // the identification of pass reads above
  a_slot_soft_read_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_rd_valid |-> walking)
  else $error("soft-store read with no pass between its acceptance and its done report");

  a_slot_passes_in_detector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_frame_q.size() <= PASS_DEPTH - 2)
  else $error("more than two passes accepted without their done reports");

  a_slot_done_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_done_valid |-> walking)
  else $error("pass done report with no pass accepted");

endmodule

bind bnc_top bnc_slot_monitor u_slot_monitor (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_event          (u_ingress.o_event),
    .i_store_valid    (u_ingress.o_store_valid),
    .i_store_slot     (u_ingress.o_store_slot),
    .i_sym_rd_valid   (u_detector.o_sym_rd_valid),
    .i_sym_rd_slot    (u_detector.o_sym_rd_slot),
    .i_soft_rd_valid  (u_detector.o_soft_rd_valid),
    .i_pass_valid     (u_detector.i_pass_valid),
    .i_pass_ready     (u_detector.o_pass_ready),
    .i_pass           (u_detector.i_pass),
    .i_pass_done_valid(u_detector.o_pass_done_valid),
    .i_jobs           (u_detector.i_jobs),
    .i_det_valid      (u_detector.o_det_valid),
    .i_det_ready      (u_detector.i_det_ready),
    .i_det_data       (u_detector.o_det_data)
);
