  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  job_alloc_t [NUM_JOBS-1:0] jobs;
  cw_soft_t [NUM_CW-1:0] cw_soft;
  code_write_t code_write;
  logic [LLR_LANES-1:0] start_valid;
  cw_start_wr_t [LLR_LANES-1:0] start_wr;
  logic [NUM_ENGINES-1:0] ext_valid;
  logic [NUM_ENGINES-1:0] ext_ready;
  extrinsic_beat_t [NUM_ENGINES-1:0] ext;
  logic wr_valid;
  slot_t wr_slot;
  sc_t wr_sc;
  logic [LAYER_W-1:0] wr_layer;
  logic wr_version;
  soft_value_t wr_data;
  logic wr_ready;
  logic publish_valid;
  publish_t publish;
  logic rd_valid;
  slot_t rd_slot;
  sc_t rd_sc;
  logic [NUM_LAYERS-1:0] rd_version;
  soft_value_t [NUM_LAYERS-1:0] rd_data;

  bnc_remapper u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_jobs           (jobs),
      .i_code_write     (code_write),
      .i_cw_start_valid (start_valid),
      .i_cw_start       (start_wr),
      .i_extrinsic_valid(ext_valid),
      .o_extrinsic_ready(ext_ready),
      .i_extrinsic      (ext),
      .i_cw_soft        (cw_soft),
      .o_soft_wr_valid  (wr_valid),
      .o_soft_wr_slot   (wr_slot),
      .o_soft_wr_sc     (wr_sc),
      .o_soft_wr_layer  (wr_layer),
      .o_soft_wr_version(wr_version),
      .o_soft_wr_data   (wr_data),
      .i_soft_wr_ready  (wr_ready),
      .o_publish_valid  (publish_valid),
      .o_publish        (publish)
  );

  bnc_soft_store u_store (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_valid  (wr_valid),
      .o_wr_ready  (wr_ready),
      .i_wr_slot   (wr_slot),
      .i_wr_sc     (wr_sc),
      .i_wr_layer  (wr_layer),
      .i_wr_version(wr_version),
      .i_wr_data   (wr_data),
      .i_rd_valid  (rd_valid),
      .i_rd_slot   (rd_slot),
      .i_rd_sc     (rd_sc),
      .i_rd_version(rd_version),
      .o_rd_data   (rd_data)
  );
