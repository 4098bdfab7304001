module bnc_soft_checker
  import bnc_pkg::*;
  import bnc_detect_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input cw_soft_t    [    NUM_CW-1:0] cw_soft,
    input logic                         soft_wr_valid,
    input logic                         soft_wr_ready,
    input slot_t                        soft_wr_slot,
    input sc_t                          soft_wr_sc,
    input logic        [   LAYER_W-1:0] soft_wr_layer,
    input logic                         soft_wr_version,
    input soft_value_t                  soft_wr_data,
    input logic                         publish_valid,
    input publish_t                     publish,
    input logic                         soft_rd_valid,
    input slot_t                        soft_rd_slot,
    input sc_t                          soft_rd_sc,
    input logic        [NUM_LAYERS-1:0] soft_rd_version,
    input cw_t                          i_write_cw,
    input owner_word_t                  i_owner,
    input soft_value_t [NUM_LAYERS-1:0] i_prior
);

  localparam int WORDS = 2 * NUM_SLOTS * SC_MAX * NUM_LAYERS;
  localparam soft_value_t ZERO_PRIOR = '{variance: SOFT_VAR_ONE, im: '0, re: '0};

  function automatic int word(logic version, slot_t slot, sc_t sc, int layer);
    return ((int'(version) * NUM_SLOTS + int'(slot)) * SC_MAX + int'(sc)) * NUM_LAYERS + layer;
  endfunction

  logic write;

  assign write = soft_wr_valid && soft_wr_ready;

  // shadow of the soft store, each word tagged with the stream that wrote it
  soft_value_t shadow_data[WORDS];
  int unsigned shadow_stream[WORDS];

  // streams are numbered from 1 and never reused, so a word from before a reset never matches
  int unsigned stream = 1;
  logic stream_wrote_r;
  cw_t stream_cw_r;
  logic stream_version_r;

  // per codeword: version under write, and the stream that was last published
  logic [NUM_CW-1:0] writing_r;
  logic [NUM_CW-1:0] writing_version_r;
  logic [NUM_CW-1:0] published_r;
  logic [NUM_CW-1:0] published_version_r;
  int unsigned published_stream_r[NUM_CW];

  always_ff @(posedge i_clk) begin
    if (write) begin
      shadow_data[word(
          soft_wr_version, soft_wr_slot, soft_wr_sc, int'(soft_wr_layer)
      )] <= soft_wr_data;
      shadow_stream[word(soft_wr_version, soft_wr_slot, soft_wr_sc, int'(soft_wr_layer))] <= stream;
    end
    if (publish_valid) begin
      stream <= stream + 1;
    end
    if (publish_valid && publish.flipped) begin
      published_stream_r[publish.cw] <= stream;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_wrote_r <= 1'b0;
      writing_r <= '0;
      published_r <= '0;
    end else begin
      // allocation and abort end the published state
      for (int cw = 0; cw < NUM_CW; cw++) begin
        if (cw_soft[cw].state != SOFT_PUBLISHED) begin
          published_r[cw] <= 1'b0;
        end
      end

      if (write) begin
        stream_wrote_r <= 1'b1;
        stream_cw_r <= i_write_cw;
        stream_version_r <= soft_wr_version;
        writing_r[i_write_cw] <= 1'b1;
        writing_version_r[i_write_cw] <= soft_wr_version;
      end

      // a report ends the stream, flipped or abandoned
      if (publish_valid) begin
        stream_wrote_r <= 1'b0;
        writing_r[publish.cw] <= 1'b0;
        if (publish.flipped) begin
          published_r[publish.cw] <= 1'b1;
          published_version_r[publish.cw] <= publish.version;
        end
      end
    end
  end

  // owner lookup, one cycle before the soft-store read as in the detector
  logic [NUM_LAYERS-1:0] lookup_used_r;
  logic [NUM_LAYERS-1:0] lookup_version_r;
  logic [NUM_LAYERS-1:0] lookup_agree_r;
  cw_t [NUM_LAYERS-1:0] lookup_cw_r;
  int unsigned lookup_stream_r[NUM_LAYERS];

  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      lookup_used_r[layer] <= i_owner[layer].owned &&
          cw_soft[i_owner[layer].cw].state == SOFT_PUBLISHED;
      lookup_version_r[layer] <= cw_soft[i_owner[layer].cw].version;
      lookup_agree_r[layer] <= published_r[i_owner[layer].cw] &&
          published_version_r[i_owner[layer].cw] == cw_soft[i_owner[layer].cw].version;
      lookup_cw_r[layer] <= i_owner[layer].cw;
      lookup_stream_r[layer] <= published_stream_r[i_owner[layer].cw];
    end
  end

  // soft-store read
  logic [NUM_LAYERS-1:0] read_written;
  logic [NUM_LAYERS-1:0] read_source_ok;
  soft_value_t [NUM_LAYERS-1:0] read_expect;

  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      int index;
      index = word(soft_rd_version[layer], soft_rd_slot, soft_rd_sc, layer);
      read_written[layer] = lookup_used_r[layer] && writing_r[lookup_cw_r[layer]] &&
          writing_version_r[lookup_cw_r[layer]] == soft_rd_version[layer];
      read_source_ok[layer] = !lookup_used_r[layer] ||
          (lookup_agree_r[layer] && soft_rd_version[layer] == lookup_version_r[layer] &&
           shadow_stream[index] == lookup_stream_r[layer]);
      read_expect[layer] = lookup_used_r[layer] ? shadow_data[index] : ZERO_PRIOR;
    end
  end

  // priors reach the datapath two cycles after the read
  logic [1:0] prior_valid_r;
  logic [1:0][NUM_LAYERS-1:0] prior_source_ok_r;
  logic [1:0][NUM_LAYERS-1:0] prior_used_r;
  soft_value_t [1:0][NUM_LAYERS-1:0] prior_expect_r;
  logic [NUM_LAYERS-1:0] prior_wrong;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prior_valid_r <= '0;
    end else begin
      prior_valid_r <= {prior_valid_r[0], soft_rd_valid};
    end
    prior_source_ok_r <= {prior_source_ok_r[0], read_source_ok};
    prior_used_r <= {prior_used_r[0], lookup_used_r};
    prior_expect_r <= {prior_expect_r[0], read_expect};
  end

  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      prior_wrong[layer] = !prior_source_ok_r[1][layer] ||
          i_prior[layer] != prior_expect_r[1][layer];
    end
  end

  // run totals
  int read_count = 0;
  int published_count = 0;
  int zero_count = 0;
  int flip_count = 0;
  int abandon_count = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && prior_valid_r[1]) begin
      read_count <= read_count + 1;
      published_count <= published_count + $countones(prior_used_r[1]);
      zero_count <= zero_count + NUM_LAYERS - $countones(prior_used_r[1]);
    end
    if (i_rst_n && publish_valid) begin
      flip_count <= flip_count + int'(publish.flipped);
      abandon_count <= abandon_count + int'(!publish.flipped);
    end
  end

  final begin
    $display(
        "soft checker: %0d extra-pass reads, %0d published priors, %0d zero priors, %0d flips, %0d abandoned streams",
        read_count, published_count, zero_count, flip_count, abandon_count);
  end

  // assertions
  a_soft_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_rd_valid |-> read_written == '0)
  else
    $error(
        "soft-store read of slot %0d sc %0d hits a version under write (layers %b)",
        soft_rd_slot,
        soft_rd_sc,
        read_written
    );

  a_soft_prior_published :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prior_valid_r[1] |-> prior_wrong == '0)
  else $error("extra-pass prior neither published nor zero prior (layers %b)", prior_wrong);

  // the bookkeeping relies on streams that do not overlap
  a_soft_stream_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && stream_wrote_r |-> i_write_cw == stream_cw_r && soft_wr_version == stream_version_r);
  a_soft_publish_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      publish_valid && stream_wrote_r |->
      !write && publish.cw == stream_cw_r && publish.version == stream_version_r);

endmodule

// the soft-store write carries no codeword, so it is taken from the remapper's output stage
bind bnc_top bnc_soft_checker u_soft_checker (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .cw_soft        (cw_soft),
    .soft_wr_valid  (soft_wr_valid),
    .soft_wr_ready  (soft_wr_ready),
    .soft_wr_slot   (soft_wr_slot),
    .soft_wr_sc     (soft_wr_sc),
    .soft_wr_layer  (soft_wr_layer),
    .soft_wr_version(soft_wr_version),
    .soft_wr_data   (soft_wr_data),
    .publish_valid  (publish_valid),
    .publish        (publish),
    .soft_rd_valid  (soft_rd_valid),
    .soft_rd_slot   (soft_rd_slot),
    .soft_rd_sc     (soft_rd_sc),
    .soft_rd_version(soft_rd_version),
    .i_write_cw     (u_remapper.u_output.cw_r),
    .i_owner        (u_detector.owner_rd_data),
    .i_prior        (u_detector.prior)
);
