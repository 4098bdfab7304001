module bnc_soft_store
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr_valid,
    output logic o_wr_ready,
    input slot_t i_wr_slot,
    input sc_t i_wr_sc,
    input logic [LAYER_W-1:0] i_wr_layer,
    input logic i_wr_version,
    input soft_value_t i_wr_data,
    input logic i_rd_valid,
    input slot_t i_rd_slot,
    input sc_t i_rd_sc,
    input logic [NUM_LAYERS-1:0] i_rd_version,
    output soft_value_t [NUM_LAYERS-1:0] o_rd_data
);

  // one bank per layer, a word per version, slot and subcarrier
  localparam int VERSION_WORDS = NUM_SLOTS * SC_MAX;
  localparam int BANK_DEPTH = 2 * VERSION_WORDS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  // each bank in groups of four macros, selected by the upper address bits
  localparam int GROUP_WORDS = 8192;
  localparam int GROUP_ADDR_W = $clog2(GROUP_WORDS);
  localparam int GROUPS = (BANK_DEPTH + GROUP_WORDS - 1) / GROUP_WORDS;
  localparam int GROUP_W = BANK_ADDR_W - GROUP_ADDR_W;
  localparam int LAST_WORDS = BANK_DEPTH - (GROUPS - 1) * GROUP_WORDS;

  // request register, macro, group read register, output register
  localparam int RETURN_STAGES = 3;

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [GROUP_W-1:0] group_t;

  function automatic bank_addr_t word_address(input logic version, input slot_t slot,
                                              input sc_t sc);
    return (version ? bank_addr_t'(VERSION_WORDS) : '0) + bank_addr_t'(slot) * bank_addr_t'(SC_MAX) +
        bank_addr_t'(sc);
  endfunction

  logic write;

  // reads take every bank, so a write waits out a read cycle
  assign o_wr_ready = i_rst_n && !i_rd_valid;
  assign write = i_wr_valid && o_wr_ready;

  // read return, shared by the layers
  logic [RETURN_STAGES-1:0] return_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_valid_r <= '0;
    end else begin
      return_valid_r <= {return_valid_r[RETURN_STAGES-2:0], i_rd_valid};
    end
  end

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_bank
    logic bank_write;
    logic bank_access;
    bank_addr_t bank_address;
    group_t bank_group;
    soft_value_t [GROUPS-1:0] group_rdata;
    group_t [RETURN_STAGES-1:0] return_group_r;
    soft_value_t read_data_r;

    assign bank_write = write && i_wr_layer == LAYER_W'(layer);
    assign bank_access = (i_rst_n && i_rd_valid) || bank_write;
    assign bank_address = i_rd_valid ? word_address(
        i_rd_version[layer], i_rd_slot, i_rd_sc
    ) : word_address(
        i_wr_version, i_wr_slot, i_wr_sc
    );
    assign bank_group = bank_address[BANK_ADDR_W-1-:GROUP_W];

    // One request register per group, placed beside its macros. Each copy loads only on a
    // request to its own group, so synthesis cannot merge the copies.
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int DEPTH = group == GROUPS - 1 ? LAST_WORDS : GROUP_WORDS;
      localparam int ROW_W = $clog2(DEPTH);

      logic hit;
      logic request_enable_r;
      logic request_write_r;
      logic [ROW_W-1:0] request_address_r;
      soft_value_t request_data_r;

      assign hit = bank_access && bank_group == group_t'(group);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          request_enable_r <= 1'b0;
          request_write_r  <= 1'b0;
        end else begin
          request_enable_r <= hit;
          request_write_r  <= hit && bank_write;
        end
      end

      always_ff @(posedge i_clk) begin
        if (hit) begin
          request_address_r <= bank_address[ROW_W-1:0];
        end
        if (hit && bank_write) begin
          request_data_r <= i_wr_data;
        end
      end

      bnc_ram_1p #(
          .DEPTH  (DEPTH),
          .WIDTH  ($bits(soft_value_t)),
          .OUT_REG(1'b1)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (request_enable_r),
          .i_we   (request_write_r),
          .i_addr (request_address_r),
          .i_wdata(request_data_r),
          .o_rdata(group_rdata[group])
      );
    end

    always_ff @(posedge i_clk) begin
      return_group_r <= {return_group_r[RETURN_STAGES-2:0], bank_group};
    end

    always_ff @(posedge i_clk) begin
      if (i_rst_n && return_valid_r[RETURN_STAGES-1]) begin
        read_data_r <= group_rdata[return_group_r[RETURN_STAGES-1]];
      end
    end

    assign o_rd_data[layer] = read_data_r;
  end

  // assertions
  if (SOFT_RD_LATENCY != RETURN_STAGES + 1) begin : g_latency_check
    $error("bnc_soft_store returns reads after RETURN_STAGES + 1 cycles");
  end

  if (GROUPS > 2 ** GROUP_W || LAST_WORDS < 2) begin : g_group_check
    $error("bnc_soft_store groups do not cover the bank");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !o_wr_ready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_sc < SC_W'(SC_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> i_wr_sc < SC_W'(SC_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !$isunknown(
      {i_rd_slot, i_rd_sc, i_rd_version}
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> !$isunknown(
      {i_wr_slot, i_wr_sc, i_wr_layer, i_wr_version, i_wr_data}
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !return_valid_r[RETURN_STAGES-1] |=> $stable(o_rd_data));

endmodule
