module bnc_weight_ring
  import bnc_pkg::*;
  import bnc_weights_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr_valid,
    output logic o_wr_ready,
    input weight_tag_t i_wr_tag,
    input weight_entry_t i_wr_data,
    input logic i_rd_valid,
    input ring_addr_t i_rd_entry,
    output weight_entry_t o_rd_data,
    output weight_progress_t o_progress,
    input logic i_release
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  localparam int BANKS = 2;
  localparam int BANK_DEPTH = RING_ENTRIES / BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int ENTRY_W = $bits(weight_entry_t);
  localparam int FRAMES = 16;
  localparam int FRAME_COUNT_W = $clog2(FRAMES + 1);
  localparam int USED_W = $clog2(RING_ENTRIES + 1);

  // request register, macro, bank read register, output register
  localparam int RETURN_STAGES = 3;

  function automatic ring_addr_t ring_next(ring_addr_t entry);
    return entry == ring_addr_t'(RING_ENTRIES - 1) ? '0 : entry + 1'b1;
  endfunction

  // write acceptance
  logic pending_r;
  weight_tag_t pending_tag_r;
  weight_entry_t pending_data_r;
  ring_addr_t pending_entry_r;
  ring_addr_t write_ptr_r;
  logic [USED_W-1:0] used_r;
  logic [FRAME_COUNT_W-1:0] frame_count;
  logic frames_full;
  logic accept;
  logic commit;

  // The ready is held low while 16 whole frames are resident, so that it does not depend on the
  // tag. Entries arrive in frame order, so only a first entry can be offered then. It is formed a
  // cycle ahead and gated by a reset copy of its own, so that the port sees a register.
  logic ready_r;
  logic ready_nxt;
  logic port_rst_n;

  bnc_reset_stage u_port_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (port_rst_n)
  );

  assign frames_full = frame_count == FRAME_COUNT_W'(FRAMES);
  assign o_wr_ready = port_rst_n && ready_r;
  assign accept = i_wr_valid && o_wr_ready;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      pending_tag_r   <= i_wr_tag;
      pending_data_r  <= i_wr_data;
      pending_entry_r <= write_ptr_r;
    end
  end

  // two banks by entry parity, reads first
  logic read_bank;
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0] bank_we;
  logic [BANK_ADDR_W-1:0] bank_addr[BANKS];
  logic [ENTRY_W-1:0] bank_rdata[BANKS];

  assign read_bank = i_rd_entry[0];
  assign commit = pending_r && !(i_rd_valid && read_bank == pending_entry_r[0]);

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_en[bank]   = 1'b0;
      bank_we[bank]   = 1'b0;
      bank_addr[bank] = BANK_ADDR_W'(pending_entry_r >> 1);
      if (i_rd_valid && read_bank == 1'(bank)) begin
        bank_en[bank]   = 1'b1;
        bank_addr[bank] = BANK_ADDR_W'(i_rd_entry >> 1);
      end else if (commit && pending_entry_r[0] == 1'(bank)) begin
        bank_en[bank] = 1'b1;
        bank_we[bank] = 1'b1;
      end
    end
  end

  // One request register per bank, placed beside its macros. Each copy loads only on a request
  // to its own bank, so synthesis cannot merge the copies. A commit copies the pending entry, so
  // the pending register is free again in the next cycle.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic request_enable_r;
    logic request_write_r;
    logic [BANK_ADDR_W-1:0] request_address_r;
    logic [ENTRY_W-1:0] request_data_r;

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        request_enable_r <= 1'b0;
        request_write_r  <= 1'b0;
      end else begin
        request_enable_r <= bank_en[bank];
        request_write_r  <= bank_we[bank];
      end
    end

    always_ff @(posedge i_clk) begin
      if (bank_en[bank]) begin
        request_address_r <= bank_addr[bank];
      end
      if (bank_we[bank]) begin
        request_data_r <= pending_data_r;
      end
    end

    bnc_ram_1p #(
        .DEPTH  (BANK_DEPTH),
        .WIDTH  (ENTRY_W),
        .OUT_REG(1'b1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (request_enable_r),
        .i_we   (request_write_r),
        .i_addr (request_address_r),
        .i_wdata(request_data_r),
        .o_rdata(bank_rdata[bank])
    );
  end

  // bank of each read on its way back, then the output register
  logic [RETURN_STAGES-1:0] return_valid_r;
  logic [RETURN_STAGES-1:0] return_bank_r;
  weight_entry_t read_data_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      return_valid_r <= '0;
    end else begin
      return_valid_r <= {return_valid_r[RETURN_STAGES-2:0], i_rd_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    return_bank_r <= {return_bank_r[RETURN_STAGES-2:0], read_bank};
  end

  always_ff @(posedge i_clk) begin
    if (rst_n && return_valid_r[RETURN_STAGES-1]) begin
      read_data_r <= bank_rdata[return_bank_r[RETURN_STAGES-1]];
    end
  end

  assign o_rd_data = read_data_r;

  // frames resident, oldest first
  logic frame_push;
  logic frame_push_ready;
  logic frame_valid;
  logic [SC_W-1:0] frame_size;
  logic frame_pop;
  logic [FRAME_COUNT_W-1:0] release_owed_r;
  logic [FRAME_COUNT_W-1:0] release_owed_held;
  logic frame_pop_held;
  logic [USED_W-1:0] used_held;
  logic [USED_W-1:0] used_freed;
  logic [USED_W-1:0] used_nxt;
  logic [FRAME_COUNT_W-1:0] frame_count_nxt;

  assign frame_push = commit && pending_tag_r.last;
  assign frame_pop  = frame_valid && (release_owed_r != '0 || i_release);

  bnc_fifo #(
      .WIDTH  (SC_W),
      .DEPTH  (FRAMES),
      .USE_RAM(1'b0)
  ) u_frames (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(frame_push),
      .o_push_ready(frame_push_ready),
      .i_push_data (pending_tag_r.sc + 1'b1),
      .o_pop_valid (frame_valid),
      .i_pop_ready (frame_pop),
      .o_pop_data  (frame_size),
      .o_count     (frame_count)
  );

  // The counters' adders read their operands masked by the reset. Otherwise
  // the synthesized adder can carry an unknown power-up value through a
  // one-cycle reset.
  assign used_held = rst_n ? used_r : '0;
  assign release_owed_held = rst_n ? release_owed_r : '0;
  assign frame_pop_held = frame_pop && rst_n;
  assign used_freed = frame_pop_held ? USED_W'(frame_size) : '0;
  assign used_nxt = used_held + USED_W'(accept) - used_freed;
  assign frame_count_nxt = frame_count + FRAME_COUNT_W'(frame_push && frame_push_ready) -
      FRAME_COUNT_W'(frame_pop_held);
  assign ready_nxt = !(accept || (pending_r && !commit)) && used_nxt < USED_W'(RING_ENTRIES) &&
      frame_count_nxt != FRAME_COUNT_W'(FRAMES);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ready_r <= 1'b1;
    end else begin
      ready_r <= ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r <= 1'b0;
      write_ptr_r <= '0;
      used_r <= '0;
      release_owed_r <= '0;
    end else begin
      if (accept) begin
        pending_r   <= 1'b1;
        write_ptr_r <= ring_next(write_ptr_r);
      end else if (commit) begin
        pending_r <= 1'b0;
      end
      used_r <= used_nxt;
      release_owed_r <= release_owed_held + FRAME_COUNT_W'(i_release) - FRAME_COUNT_W'(frame_pop_held);
    end
  end

  // progress of the frame being written
  weight_progress_t progress_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      progress_r <= '0;
    end else if (commit) begin
      progress_r.valid <= 1'b1;
      progress_r.complete <= pending_tag_r.last;
      if (pending_tag_r.first) begin
        progress_r.frame_id <= pending_tag_r.frame_id;
        progress_r.base <= pending_entry_r;
        progress_r.written <= sc_t'(1);
      end else begin
        progress_r.written <= progress_r.written + 1'b1;
      end
    end
  end

  assign o_progress = progress_r;

  // assertions
  if (WEIGHT_RD_LATENCY != RETURN_STAGES + 1) begin : g_latency_check
    $error("bnc_weight_ring returns reads after RETURN_STAGES + 1 cycles");
  end

  assert property (@(posedge i_clk) disable iff (!rst_n) !frame_push || frame_push_ready);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_wr_valid && frames_full |-> i_wr_tag.first);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(commit && !pending_tag_r.first) || (pending_tag_r.sc == progress_r.written));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(commit && pending_tag_r.first) || (progress_r.complete || !progress_r.valid));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(commit && pending_tag_r.first) || (pending_tag_r.sc == '0));
  assert property (@(posedge i_clk) disable iff (!rst_n) used_r <= USED_W'(RING_ENTRIES));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      ready_r == (!pending_r && used_r < USED_W'(RING_ENTRIES) && !frames_full));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      release_owed_r <= FRAME_COUNT_W'(FRAMES));
  assert property (@(posedge i_clk) disable iff (!rst_n) !(bank_we[0] && bank_we[1]));
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !return_valid_r[RETURN_STAGES-1] |=> $stable(o_rd_data));

endmodule
