module bnc_ingress_output
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_fft_valid,
    input  logic                            i_fft_first,
    input  logic signed [INGRESS_OUT_W-1:0] i_fft_re,
    input  logic signed [INGRESS_OUT_W-1:0] i_fft_im,
    input  logic                            i_tag_valid,
    input  block_tag_t                      i_tag,
    output logic                            o_tag_pop,
    output logic                            o_store_valid,
    output slot_t                           o_store_slot,
    output logic        [        ANT_W-1:0] o_store_antenna,
    output sc_t                             o_store_sc,
    output iq_t                             o_store_data,
    output logic                            o_pilot_valid,
    output logic        [        ANT_W-1:0] o_pilot_antenna,
    output sc_t                             o_pilot_sc,
    output iq_t                             o_pilot_data,
    output logic                            o_pilot_last,
    output frame_cfg_t                      o_pilot_cfg,
    output logic                            o_symbol_done,
    output logic                            o_frame_end,
    output logic                            o_pilot_done,
    output block_tag_t                      o_done_tag,
    output slot_mark_t  [    NUM_SLOTS-1:0] o_slot_marks
);

  localparam int ROUND_W = INGRESS_OUT_W - INGRESS_FRAC + 1;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;

  typedef logic signed [ROUND_W-1:0] round_t;

  function automatic sample_t round_saturate(input logic signed [INGRESS_OUT_W-1:0] value);
    round_t rounded;
    rounded = round_t'((value + INGRESS_OUT_W'(2 ** (INGRESS_FRAC - 1))) >>> INGRESS_FRAC);
    if (rounded > round_t'(SAMPLE_MAX)) begin
      return sample_t'(SAMPLE_MAX);
    end else if (rounded < -round_t'(SAMPLE_MAX + 1)) begin
      return sample_t'(-(SAMPLE_MAX + 1));
    end
    return sample_t'(rounded);
  endfunction

  block_tag_t tag_r;
  logic s1_valid_r;
  logic [10:0] s1_position_r;
  iq_t s1_data_r;
  logic [10:0] position;

  logic s2_used_r;
  logic s2_store_r;
  logic s2_end_r;
  sc_t s2_sc_r;
  iq_t s2_data_r;
  block_tag_t s2_tag_r;
  slot_t store_slot_r;
  logic [ANT_W-1:0] store_antenna_r;

  logic [11:0] points;
  logic [3:0] log2_points;
  logic [10:0] bin;
  logic [11:0] half_sc;
  logic [11:0] negative_start;
  logic used;
  sc_t sc;
  logic block_end;

  logic write_bank_r;
  logic read_active_r;
  logic read_bank_r;
  logic read_bank_pipe_r;
  sc_t read_sc_r;
  block_tag_t read_tag_r;
  logic [1:0] read_valid_r;
  logic [1:0] read_last_r;
  logic [1:0][SC_W-1:0] read_sc_pipe_r;
  logic [1:0][31:0] bank_rdata;
  logic read_last;
  iq_t pilot_data_r;
  logic [ANT_W-1:0] pilot_antenna_r;
  frame_cfg_t pilot_cfg_r;
  logic pilot_end;

  // stage 1, output rounding and the block tag
  assign o_tag_pop = i_fft_valid && i_fft_first;
  assign position  = i_fft_first ? '0 : s1_position_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_position_r <= '0;
    end else begin
      s1_valid_r <= i_fft_valid;
      if (i_fft_valid) begin
        s1_position_r <= position;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_tag_pop) begin
      tag_r <= i_tag;
    end
    s1_data_r.re <= round_saturate(i_fft_re);
    s1_data_r.im <= round_saturate(i_fft_im);
  end

  // stage 2, bin and logical subcarrier
  assign points = fft_points(tag_r.cfg.fft_size);
  assign log2_points = 4'(9 + int'(tag_r.cfg.fft_size));
  assign bin = bit_reverse(s1_position_r, int'(log2_points));
  assign half_sc = 12'(tag_r.cfg.num_sc[SC_W-1:1]);
  assign negative_start = points - half_sc;

  always_comb begin
    used = 1'b0;
    sc   = '0;
    if (12'(bin) >= negative_start) begin
      used = 1'b1;
      sc   = SC_W'(12'(bin) - negative_start);
    end else if (bin != '0 && 12'(bin) <= half_sc) begin
      used = 1'b1;
      sc   = SC_W'(12'(bin) + half_sc - 1'b1);
    end
  end

  assign block_end = s1_valid_r && 12'(s1_position_r) == points - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_used_r  <= 1'b0;
      s2_store_r <= 1'b0;
      s2_end_r   <= 1'b0;
    end else begin
      s2_used_r  <= s1_valid_r && used;
      s2_store_r <= s1_valid_r && used && tag_r.symbol != '0;
      s2_end_r   <= block_end;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_sc_r   <= sc;
    s2_data_r <= s1_data_r;
  end

  // The tag fields at the ports have copies of their own, because the tags also drive the slot
  // marks, the read-out compare and the event tags. Both copies are kept, or synthesis merges
  // them into one register again.
  (* keep *)
  always_ff @(posedge i_clk) begin
    s2_tag_r <= tag_r;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    store_slot_r <= tag_r.slot;
    store_antenna_r <= tag_r.antenna;
  end

  // data symbols go straight to the ring
  assign o_store_valid = s2_store_r;
  assign o_store_slot = store_slot_r;
  assign o_store_antenna = store_antenna_r;
  assign o_store_sc = s2_sc_r;
  assign o_store_data = s2_data_r;

  // pilot reorder, two banks in turn
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write;
    logic read;

    assign write = s2_used_r && s2_tag_r.symbol == '0 && write_bank_r == 1'(bank);
    assign read  = read_active_r && read_bank_r == 1'(bank);

    bnc_ram_1p #(
        .DEPTH  (SC_MAX),
        .WIDTH  (32),
        .OUT_REG(1'b0)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (write ? s2_sc_r : read_sc_r),
        .i_wdata(s2_data_r),
        .o_rdata(bank_rdata[bank])
    );

    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && read));
  end

  assign read_last = read_active_r && read_sc_r == read_tag_r.cfg.num_sc - 1'b1;
  assign pilot_end = s2_end_r && s2_tag_r.symbol == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_bank_r <= 1'b0;
      read_active_r <= 1'b0;
      read_bank_r <= 1'b0;
      read_sc_r <= '0;
      read_valid_r <= '0;
      read_last_r <= '0;
    end else begin
      read_valid_r <= {read_valid_r[0], read_active_r};
      read_last_r  <= {read_last_r[0], read_last};
      if (read_active_r) begin
        read_sc_r <= read_sc_r + 1'b1;
        if (read_last) begin
          read_active_r <= 1'b0;
        end
      end
      if (pilot_end) begin
        write_bank_r <= !write_bank_r;
        read_bank_r <= write_bank_r;
        read_active_r <= 1'b1;
        read_sc_r <= '0;
      end
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (pilot_end) begin
      read_tag_r <= s2_tag_r;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (pilot_end) begin
      pilot_antenna_r <= s2_tag_r.antenna;
      pilot_cfg_r <= s2_tag_r.cfg;
    end
  end

  always_ff @(posedge i_clk) begin
    read_sc_pipe_r <= {read_sc_pipe_r[0], read_sc_r};
    read_bank_pipe_r <= read_bank_r;
    pilot_data_r <= bank_rdata[read_bank_pipe_r];
  end

  assign o_pilot_valid = read_valid_r[1];
  assign o_pilot_antenna = pilot_antenna_r;
  assign o_pilot_sc = read_sc_pipe_r[1];
  assign o_pilot_data = pilot_data_r;
  assign o_pilot_last = read_last_r[1];
  assign o_pilot_cfg = pilot_cfg_r;

  // events
  assign o_symbol_done = s2_end_r && s2_tag_r.symbol != '0 && s2_tag_r.antenna == ANT_W'(NUM_ANT - 1);
  assign o_frame_end = o_symbol_done && s2_tag_r.last;
  assign o_pilot_done = read_valid_r[1] && read_last_r[1] && read_tag_r.antenna == ANT_W'(NUM_ANT - 1);
  assign o_done_tag = o_pilot_done ? read_tag_r : s2_tag_r;

  // Data-slot marks. A slot is marked when its symbol's antenna-0 block leaves the FFT, which
  // is at least three cycles before the first store write, because the detector acts on its
  // own registered copy and must see the mark before that write.
  slot_mark_t [NUM_SLOTS-1:0] marks_r;
  sequence_t sequence_r;
  logic mark_start;

  assign mark_start = o_tag_pop && i_tag.symbol != '0 && i_tag.antenna == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marks_r <= '0;
      sequence_r <= '0;
    end else begin
      if (o_symbol_done) begin
        marks_r[s2_tag_r.slot].writing <= 1'b0;
      end
      if (mark_start) begin
        marks_r[i_tag.slot] <= '{writing: 1'b1, number: sequence_r};
        sequence_r <= sequence_r + 1'b1;
      end
    end
  end

  assign o_slot_marks = marks_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_pop |-> i_tag_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_start |-> i_tag.slot == sequence_r[SLOT_W-1:0]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tag_pop && i_tag.symbol != '0 && i_tag.antenna != '0 |->
      marks_r[i_tag.slot].writing && marks_r[i_tag.slot].number[SLOT_W-1:0] == i_tag.slot);

`ifndef SYNTHESIS
  // a write finds its slot marked in the cycle before it, as the detector's copy shows it
  logic [NUM_SLOTS-1:0] writing_before_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      writing_before_r[slot] <= marks_r[slot].writing;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_store_valid |-> marks_r[o_store_slot].writing && writing_before_r[o_store_slot]);
`endif

  // a new pilot block never ends while the previous one is still read out
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pilot_end |-> !read_active_r || read_last);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_store_valid |-> store_slot_r == s2_tag_r.slot && store_antenna_r == s2_tag_r.antenna);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pilot_valid |-> pilot_antenna_r == read_tag_r.antenna && pilot_cfg_r == read_tag_r.cfg);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pilot_done && o_symbol_done));

endmodule
