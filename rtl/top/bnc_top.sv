module bnc_top
  import bnc_pkg::*;
  import bnc_front_pkg::CHEST_LANES;
  import bnc_weights_pkg::*;
  import bnc_detect_pkg::*;
  import bnc_decode_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,

    input  logic [NUM_ANT-1:0]                i_ant_tvalid,
    input  logic [NUM_ANT-1:0][31:0]          i_ant_tdata,
    input  logic [NUM_ANT-1:0]                i_ant_tuser,
    output logic [NUM_ANT-1:0]                o_ant_tready,

    input  logic                              i_s_axil_awvalid,
    output logic                              o_s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0]            i_s_axil_awaddr,
    input  logic [2:0]                        i_s_axil_awprot,
    input  logic                              i_s_axil_wvalid,
    output logic                              o_s_axil_wready,
    input  logic [AXIL_DATA_W-1:0]            i_s_axil_wdata,
    input  logic [3:0]                        i_s_axil_wstrb,
    output logic                              o_s_axil_bvalid,
    input  logic                              i_s_axil_bready,
    output logic [1:0]                        o_s_axil_bresp,
    input  logic                              i_s_axil_arvalid,
    output logic                              o_s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0]            i_s_axil_araddr,
    input  logic [2:0]                        i_s_axil_arprot,
    output logic                              o_s_axil_rvalid,
    input  logic                              i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0]            o_s_axil_rdata,
    output logic [1:0]                        o_s_axil_rresp,

    output logic                              o_m_axi_awvalid,
    input  logic                              i_m_axi_awready,
    output logic [AXI_ID_W-1:0]               o_m_axi_awid,
    output logic [ADDR_W-1:0]                 o_m_axi_awaddr,
    output logic [7:0]                        o_m_axi_awlen,
    output logic [2:0]                        o_m_axi_awsize,
    output logic [1:0]                        o_m_axi_awburst,
    output logic [3:0]                        o_m_axi_awcache,
    output logic [2:0]                        o_m_axi_awprot,
    output logic                              o_m_axi_wvalid,
    input  logic                              i_m_axi_wready,
    output logic [AXI_DATA_W-1:0]             o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0]             o_m_axi_wstrb,
    output logic                              o_m_axi_wlast,
    input  logic                              i_m_axi_bvalid,
    output logic                              o_m_axi_bready,
    input  logic [AXI_ID_W-1:0]               i_m_axi_bid,
    input  logic [1:0]                        i_m_axi_bresp,
    output logic                              o_m_axi_arvalid,
    input  logic                              i_m_axi_arready,
    output logic [AXI_ID_W-1:0]               o_m_axi_arid,
    output logic [ADDR_W-1:0]                 o_m_axi_araddr,
    output logic [7:0]                        o_m_axi_arlen,
    output logic [2:0]                        o_m_axi_arsize,
    output logic [1:0]                        o_m_axi_arburst,
    output logic [3:0]                        o_m_axi_arcache,
    output logic [2:0]                        o_m_axi_arprot,
    input  logic                              i_m_axi_rvalid,
    output logic                              o_m_axi_rready,
    input  logic [AXI_ID_W-1:0]               i_m_axi_rid,
    input  logic [AXI_DATA_W-1:0]             i_m_axi_rdata,
    input  logic [1:0]                        i_m_axi_rresp,
    input  logic                              i_m_axi_rlast,

    output logic                              o_irq_completion,
    output logic                              o_irq_error,
    output logic                              o_irq_frame
);

  // host configuration
  logic                                       enable;
  logic                                       armed_valid;
  frame_cfg_t                                 armed_cfg;
  logic                                       armed_take;
  logic                                       start_room;
  user_cfg_t [NUM_USERS-1:0]                  users;
  code_write_t                                code_write;
  logic [CRC_W-1:0]                           crc_poly;
  logic [15:0]                                noise_floor;
  cycle_t                                     watchdog_limit;
  cycle_t                                     latency_budget;
  cycle_t                                     cycle;

  // ingress
  frame_event_t                               frame_event;
  logic                                       pilot_valid;
  logic [ANT_W-1:0]                           pilot_antenna;
  sc_t                                        pilot_sc;
  iq_t                                        pilot_data;
  logic                                       pilot_last;
  frame_cfg_t                                 pilot_cfg;
  logic                                       store_valid;
  slot_t                                      store_slot;
  logic [ANT_W-1:0]                           store_antenna;
  sc_t                                        store_sc;
  iq_t                                        store_data;
  slot_mark_t [NUM_SLOTS-1:0]                 slot_marks;

  // channel ring
  logic [CHEST_LANES-1:0]                     chan_wr_valid;
  ring_addr_t [CHEST_LANES-1:0]               chan_wr_entry;
  logic [CHEST_LANES-1:0][ANT_W-1:0]          chan_wr_antenna;
  chan_t [CHEST_LANES-1:0][NUM_LAYERS-1:0]    chan_wr_data;
  chan_frame_t                                chan_frame;
  logic                                       chan_release;
  logic                                       chan_rd_valid;
  ring_addr_t                                 chan_rd_entry;
  chan_entry_t                                chan_rd_data;
  logic [NOISE_VAR_W-1:0]                     chan_rd_noise_var;
  logic                                       noise_wr_valid;
  ring_addr_t                                 noise_wr_entry;
  logic [NOISE_VAR_W-1:0]                     noise_wr_data;

  // weight path
  logic                                       qr_in_valid;
  logic                                       qr_in_ready;
  qr_in_t                                     qr_in_data;
  logic                                       h_valid;
  logic                                       h_ready;
  h_pass_t                                    h_data;
  logic                                       qr_out_valid;
  logic                                       qr_out_ready;
  qr_out_t                                    qr_out_data;
  logic                                       weight_wr_valid;
  logic                                       weight_wr_ready;
  weight_tag_t                                weight_wr_tag;
  weight_entry_t                              weight_wr_data;
  logic                                       weight_rd_valid;
  ring_addr_t                                 weight_rd_entry;
  weight_entry_t                              weight_rd_data;
  weight_progress_t                           weight_progress;
  logic                                       weight_release;

  // detection
  job_alloc_t [NUM_JOBS-1:0]                  jobs;
  cw_soft_t [NUM_CW-1:0]                      cw_soft;
  logic                                       pass_valid;
  logic                                       pass_ready;
  pass_cmd_t                                  pass_cmd;
  logic                                       sym_rd_valid;
  slot_t                                      sym_rd_slot;
  sc_t                                        sym_rd_sc;
  iq_t [NUM_ANT-1:0]                          sym_rd_data;
  logic                                       soft_rd_valid;
  slot_t                                      soft_rd_slot;
  sc_t                                        soft_rd_sc;
  logic [NUM_LAYERS-1:0]                      soft_rd_version;
  soft_value_t [NUM_LAYERS-1:0]               soft_rd_data;
  logic                                       det_valid;
  logic                                       det_ready;
  det_beat_t                                  det_data;
  logic                                       sweep_done_valid;
  sweep_done_t                                sweep_done;
  logic                                       pass_done_valid;
  pass_cmd_t                                  pass_done;
  logic [LLR_LANES-1:0]                       cw_start_valid;
  cw_start_wr_t [LLR_LANES-1:0]               cw_start;
  logic                                       llr_valid;
  logic                                       llr_ready;
  llr_beat_t                                  llr_data;

  // soft symbols
  logic                                       soft_wr_valid;
  logic                                       soft_wr_ready;
  slot_t                                      soft_wr_slot;
  sc_t                                        soft_wr_sc;
  logic [LAYER_W-1:0]                         soft_wr_layer;
  logic                                       soft_wr_version;
  soft_value_t                                soft_wr_data;
  logic                                       publish_valid;
  publish_t                                   publish;

  // decoding
  logic                                       cw_ready_valid;
  cw_ready_t                                  cw_ready;
  logic                                       decode_valid;
  logic                                       decode_ready;
  decode_cmd_t                                decode_cmd;
  logic [NUM_ENGINES-1:0]                     load_valid;
  logic [NUM_ENGINES-1:0]                     load_ready;
  load_beat_t [NUM_ENGINES-1:0]               load_beat;
  logic [NUM_ENGINES-1:0]                     result_valid;
  logic [NUM_ENGINES-1:0]                     result_ready;
  decode_result_t [NUM_ENGINES-1:0]           result;
  logic [NUM_ENGINES-1:0]                     engine_done_valid;
  engine_done_t [NUM_ENGINES-1:0]             engine_done;
  logic [NUM_ENGINES-1:0]                     extrinsic_valid;
  logic [NUM_ENGINES-1:0]                     extrinsic_ready;
  extrinsic_beat_t [NUM_ENGINES-1:0]          extrinsic;
  logic [NUM_ENGINES-1:0]                     writeback_valid;
  logic [NUM_ENGINES-1:0]                     writeback_ready;
  writeback_beat_t [NUM_ENGINES-1:0]          writeback;
  logic                                       abort_job_valid;
  job_t                                       abort_job;

  // dma clients
  logic [DMA_WRITERS-1:0]                     dma_wr_req_valid;
  logic [DMA_WRITERS-1:0]                     dma_wr_req_ready;
  dma_req_t [DMA_WRITERS-1:0]                 dma_wr_req;
  logic [DMA_WRITERS-1:0]                     dma_wr_data_valid;
  logic [DMA_WRITERS-1:0]                     dma_wr_data_ready;
  dma_wdata_t [DMA_WRITERS-1:0]               dma_wr_data;
  logic                                       dma_rd_req_valid;
  logic                                       dma_rd_req_ready;
  dma_req_t                                   dma_rd_req;
  logic                                       dma_rd_data_valid;
  logic                                       dma_rd_data_ready;
  dma_rdata_t                                 dma_rd_data;
  logic                                       dma_done_valid;
  dma_done_t                                  dma_done;

  // jobs and completions
  logic                                       job_valid;
  logic                                       job_ready;
  host_job_t                                  host_job;
  logic                                       abort_valid;
  logic [15:0]                                abort_tag;
  logic                                       abort_miss;
  logic                                       compl_valid;
  logic                                       compl_ready;
  completion_t                                compl;

  // front end
  bnc_ingress u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (enable),
      .i_ant_tvalid    (i_ant_tvalid),
      .i_ant_tdata     (i_ant_tdata),
      .i_ant_tuser     (i_ant_tuser),
      .o_ant_tready    (o_ant_tready),
      .i_armed_valid   (armed_valid),
      .i_armed_cfg     (armed_cfg),
      .i_start_room    (start_room),
      .o_armed_take    (armed_take),
      .o_event         (frame_event),
      .o_pilot_valid   (pilot_valid),
      .o_pilot_antenna (pilot_antenna),
      .o_pilot_sc      (pilot_sc),
      .o_pilot_data    (pilot_data),
      .o_pilot_last    (pilot_last),
      .o_pilot_cfg     (pilot_cfg),
      .o_store_valid   (store_valid),
      .o_store_slot    (store_slot),
      .o_store_antenna (store_antenna),
      .o_store_sc      (store_sc),
      .o_store_data    (store_data),
      .o_slot_marks    (slot_marks)
  );

  bnc_symbol_store u_symbol_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (store_valid),
      .i_wr_slot    (store_slot),
      .i_wr_antenna (store_antenna),
      .i_wr_sc      (store_sc),
      .i_wr_data    (store_data),
      .i_rd_valid   (sym_rd_valid),
      .i_rd_slot    (sym_rd_slot),
      .i_rd_sc      (sym_rd_sc),
      .o_rd_data    (sym_rd_data)
  );

  bnc_chest u_chest (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_jobs            (jobs),
      .i_pilot_valid     (pilot_valid),
      .i_pilot_antenna   (pilot_antenna),
      .i_pilot_sc        (pilot_sc),
      .i_pilot_data      (pilot_data),
      .i_pilot_last      (pilot_last),
      .i_pilot_cfg       (pilot_cfg),
      .o_chan_wr_valid   (chan_wr_valid),
      .o_chan_wr_entry   (chan_wr_entry),
      .o_chan_wr_antenna (chan_wr_antenna),
      .o_chan_wr_data    (chan_wr_data),
      .o_noise_wr_valid  (noise_wr_valid),
      .o_noise_wr_entry  (noise_wr_entry),
      .o_noise_wr_data   (noise_wr_data),
      .o_chan_frame      (chan_frame),
      .i_chan_release    (chan_release)
  );

  bnc_channel_ring u_channel_ring (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (chan_wr_valid),
      .i_wr_entry   (chan_wr_entry),
      .i_wr_antenna (chan_wr_antenna),
      .i_wr_data    (chan_wr_data),
      .i_noise_wr_valid (noise_wr_valid),
      .i_noise_wr_entry (noise_wr_entry),
      .i_noise_wr_data  (noise_wr_data),
      .i_rd_valid   (chan_rd_valid),
      .i_rd_entry   (chan_rd_entry),
      .o_rd_data    (chan_rd_data),
      .o_rd_noise_var   (chan_rd_noise_var)
  );

  // channel inversion
  bnc_gram u_gram (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chan_frame    (chan_frame),
      .o_chan_rd_valid (chan_rd_valid),
      .o_chan_rd_entry (chan_rd_entry),
      .i_chan_rd_data  (chan_rd_data),
      .i_chan_rd_noise_var (chan_rd_noise_var),
      .o_chan_release  (chan_release),
      .i_noise_floor   (noise_floor),
      .o_qr_valid      (qr_in_valid),
      .i_qr_ready      (qr_in_ready),
      .o_qr_data       (qr_in_data),
      .o_h_valid       (h_valid),
      .i_h_ready       (h_ready),
      .o_h_data        (h_data)
  );

  bnc_qr u_qr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (qr_in_valid),
      .o_ready (qr_in_ready),
      .i_data  (qr_in_data),
      .o_valid (qr_out_valid),
      .i_ready (qr_out_ready),
      .o_data  (qr_out_data)
  );

  bnc_backsub u_backsub (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_qr_valid (qr_out_valid),
      .o_qr_ready (qr_out_ready),
      .i_qr_data  (qr_out_data),
      .i_h_valid  (h_valid),
      .o_h_ready  (h_ready),
      .i_h_data   (h_data),
      .o_wr_valid (weight_wr_valid),
      .i_wr_ready (weight_wr_ready),
      .o_wr_tag   (weight_wr_tag),
      .o_wr_data  (weight_wr_data)
  );

  bnc_weight_ring u_weight_ring (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (weight_wr_valid),
      .o_wr_ready (weight_wr_ready),
      .i_wr_tag   (weight_wr_tag),
      .i_wr_data  (weight_wr_data),
      .i_rd_valid (weight_rd_valid),
      .i_rd_entry (weight_rd_entry),
      .o_rd_data  (weight_rd_data),
      .o_progress (weight_progress),
      .i_release  (weight_release)
  );

  // detection and soft symbols
  bnc_detector u_detector (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_event            (frame_event),
      .i_slot_marks       (slot_marks),
      .i_weight_progress  (weight_progress),
      .i_jobs             (jobs),
      .i_cw_soft          (cw_soft),
      .i_pass_valid       (pass_valid),
      .o_pass_ready       (pass_ready),
      .i_pass             (pass_cmd),
      .o_sym_rd_valid     (sym_rd_valid),
      .o_sym_rd_slot      (sym_rd_slot),
      .o_sym_rd_sc        (sym_rd_sc),
      .i_sym_rd_data      (sym_rd_data),
      .o_weight_rd_valid  (weight_rd_valid),
      .o_weight_rd_entry  (weight_rd_entry),
      .i_weight_rd_data   (weight_rd_data),
      .o_soft_rd_valid    (soft_rd_valid),
      .o_soft_rd_slot     (soft_rd_slot),
      .o_soft_rd_sc       (soft_rd_sc),
      .o_soft_rd_version  (soft_rd_version),
      .i_soft_rd_data     (soft_rd_data),
      .o_det_valid        (det_valid),
      .i_det_ready        (det_ready),
      .o_det_data         (det_data),
      .o_sweep_done_valid (sweep_done_valid),
      .o_sweep_done       (sweep_done),
      .o_pass_done_valid  (pass_done_valid),
      .o_pass_done        (pass_done),
      .o_cw_start_valid   (cw_start_valid),
      .o_cw_start         (cw_start)
  );

  bnc_demapper u_demapper (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (det_valid),
      .o_ready (det_ready),
      .i_data  (det_data),
      .o_valid (llr_valid),
      .i_ready (llr_ready),
      .o_data  (llr_data)
  );

  bnc_remapper u_remapper (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_jobs            (jobs),
      .i_code_write      (code_write),
      .i_cw_start_valid  (cw_start_valid),
      .i_cw_start        (cw_start),
      .i_extrinsic_valid (extrinsic_valid),
      .o_extrinsic_ready (extrinsic_ready),
      .i_extrinsic       (extrinsic),
      .i_cw_soft         (cw_soft),
      .o_soft_wr_valid   (soft_wr_valid),
      .o_soft_wr_slot    (soft_wr_slot),
      .o_soft_wr_sc      (soft_wr_sc),
      .o_soft_wr_layer   (soft_wr_layer),
      .o_soft_wr_version (soft_wr_version),
      .o_soft_wr_data    (soft_wr_data),
      .i_soft_wr_ready   (soft_wr_ready),
      .o_publish_valid   (publish_valid),
      .o_publish         (publish)
  );

  bnc_soft_store u_soft_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (soft_wr_valid),
      .o_wr_ready   (soft_wr_ready),
      .i_wr_slot    (soft_wr_slot),
      .i_wr_sc      (soft_wr_sc),
      .i_wr_layer   (soft_wr_layer),
      .i_wr_version (soft_wr_version),
      .i_wr_data    (soft_wr_data),
      .i_rd_valid   (soft_rd_valid),
      .i_rd_slot    (soft_rd_slot),
      .i_rd_sc      (soft_rd_sc),
      .i_rd_version (soft_rd_version),
      .o_rd_data    (soft_rd_data)
  );

  // rate recovery and decoders
  bnc_rate_recovery u_rate_recovery (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_users              (users),
      .i_jobs               (jobs),
      .i_code_write         (code_write),
      .i_llr_valid          (llr_valid),
      .o_llr_ready          (llr_ready),
      .i_llr                (llr_data),
      .o_cw_ready_valid     (cw_ready_valid),
      .o_cw_ready           (cw_ready),
      .i_decode_valid       (decode_valid),
      .o_decode_ready       (decode_ready),
      .i_decode             (decode_cmd),
      .o_load_valid         (load_valid),
      .i_load_ready         (load_ready),
      .o_load               (load_beat),
      .i_engine_done_valid  (engine_done_valid),
      .i_engine_done        (engine_done),
      .i_writeback_valid    (writeback_valid),
      .o_writeback_ready    (writeback_ready),
      .i_writeback          (writeback),
      .o_harq_rd_req_valid  (dma_rd_req_valid),
      .i_harq_rd_req_ready  (dma_rd_req_ready),
      .o_harq_rd_req        (dma_rd_req),
      .i_harq_rd_data_valid (dma_rd_data_valid),
      .o_harq_rd_data_ready (dma_rd_data_ready),
      .i_harq_rd_data       (dma_rd_data),
      .o_harq_wr_req_valid  (dma_wr_req_valid[DMA_WRITER_HARQ]),
      .i_harq_wr_req_ready  (dma_wr_req_ready[DMA_WRITER_HARQ]),
      .o_harq_wr_req        (dma_wr_req[DMA_WRITER_HARQ]),
      .o_harq_wr_data_valid (dma_wr_data_valid[DMA_WRITER_HARQ]),
      .i_harq_wr_data_ready (dma_wr_data_ready[DMA_WRITER_HARQ]),
      .o_harq_wr_data       (dma_wr_data[DMA_WRITER_HARQ]),
      .i_abort_valid        (abort_job_valid),
      .i_abort_job          (abort_job)
  );

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    bnc_ldpc_engine #(
        .ENGINE(engine)
    ) u_ldpc_engine (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_code_write      (code_write),
        .i_crc_poly        (crc_poly),
        .i_load_valid      (load_valid[engine]),
        .o_load_ready      (load_ready[engine]),
        .i_load            (load_beat[engine]),
        .o_result_valid    (result_valid[engine]),
        .i_result_ready    (result_ready[engine]),
        .o_result          (result[engine]),
        .o_done_valid      (engine_done_valid[engine]),
        .o_done            (engine_done[engine]),
        .o_wr_req_valid    (dma_wr_req_valid[engine]),
        .i_wr_req_ready    (dma_wr_req_ready[engine]),
        .o_wr_req          (dma_wr_req[engine]),
        .o_wr_data_valid   (dma_wr_data_valid[engine]),
        .i_wr_data_ready   (dma_wr_data_ready[engine]),
        .o_wr_data         (dma_wr_data[engine]),
        .o_extrinsic_valid (extrinsic_valid[engine]),
        .i_extrinsic_ready (extrinsic_ready[engine]),
        .o_extrinsic       (extrinsic[engine]),
        .o_writeback_valid (writeback_valid[engine]),
        .i_writeback_ready (writeback_ready[engine]),
        .o_writeback       (writeback[engine]),
        .i_abort_valid     (abort_job_valid),
        .i_abort_job       (abort_job)
    );
  end

  // control
  bnc_scheduler u_scheduler (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cycle            (cycle),
      .i_watchdog_limit   (watchdog_limit),
      .i_latency_budget   (latency_budget),
      .i_users            (users),
      .i_job_valid        (job_valid),
      .o_job_ready        (job_ready),
      .i_job              (host_job),
      .i_abort_valid      (abort_valid),
      .i_abort_tag        (abort_tag),
      .o_abort_miss       (abort_miss),
      .i_event            (frame_event),
      .o_start_room       (start_room),
      .i_chan_frame       (chan_frame),
      .i_weight_progress  (weight_progress),
      .o_weight_release   (weight_release),
      .i_sweep_done_valid (sweep_done_valid),
      .i_sweep_done       (sweep_done),
      .o_jobs             (jobs),
      .i_cw_ready_valid   (cw_ready_valid),
      .i_cw_ready         (cw_ready),
      .o_decode_valid     (decode_valid),
      .i_decode_ready     (decode_ready),
      .o_decode           (decode_cmd),
      .i_result_valid     (result_valid),
      .o_result_ready     (result_ready),
      .i_result           (result),
      .i_dma_done_valid   (dma_done_valid),
      .i_dma_done         (dma_done),
      .i_publish_valid    (publish_valid),
      .i_publish          (publish),
      .o_cw_soft          (cw_soft),
      .o_pass_valid       (pass_valid),
      .i_pass_ready       (pass_ready),
      .o_pass             (pass_cmd),
      .i_pass_done_valid  (pass_done_valid),
      .i_pass_done        (pass_done),
      .o_abort_job_valid  (abort_job_valid),
      .o_abort_job        (abort_job),
      .o_compl_valid      (compl_valid),
      .i_compl_ready      (compl_ready),
      .o_compl            (compl)
  );

  bnc_host u_host (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s_axil_awvalid (i_s_axil_awvalid),
      .o_s_axil_awready (o_s_axil_awready),
      .i_s_axil_awaddr  (i_s_axil_awaddr),
      .i_s_axil_awprot  (i_s_axil_awprot),
      .i_s_axil_wvalid  (i_s_axil_wvalid),
      .o_s_axil_wready  (o_s_axil_wready),
      .i_s_axil_wdata   (i_s_axil_wdata),
      .i_s_axil_wstrb   (i_s_axil_wstrb),
      .o_s_axil_bvalid  (o_s_axil_bvalid),
      .i_s_axil_bready  (i_s_axil_bready),
      .o_s_axil_bresp   (o_s_axil_bresp),
      .i_s_axil_arvalid (i_s_axil_arvalid),
      .o_s_axil_arready (o_s_axil_arready),
      .i_s_axil_araddr  (i_s_axil_araddr),
      .i_s_axil_arprot  (i_s_axil_arprot),
      .o_s_axil_rvalid  (o_s_axil_rvalid),
      .i_s_axil_rready  (i_s_axil_rready),
      .o_s_axil_rdata   (o_s_axil_rdata),
      .o_s_axil_rresp   (o_s_axil_rresp),
      .o_irq_completion (o_irq_completion),
      .o_irq_error      (o_irq_error),
      .o_irq_frame      (o_irq_frame),
      .o_enable         (enable),
      .o_armed_valid    (armed_valid),
      .o_armed_cfg      (armed_cfg),
      .i_armed_take     (armed_take),
      .i_start_room     (start_room),
      .i_event          (frame_event),
      .i_chan_frame     (chan_frame),
      .o_users          (users),
      .o_code_write     (code_write),
      .o_crc_poly       (crc_poly),
      .o_noise_floor    (noise_floor),
      .o_watchdog_limit (watchdog_limit),
      .o_latency_budget (latency_budget),
      .o_cycle          (cycle),
      .i_jobs           (jobs),
      .o_job_valid      (job_valid),
      .i_job_ready      (job_ready),
      .o_job            (host_job),
      .o_abort_valid    (abort_valid),
      .o_abort_tag      (abort_tag),
      .i_abort_miss     (abort_miss),
      .i_compl_valid    (compl_valid),
      .o_compl_ready    (compl_ready),
      .i_compl          (compl)
  );

  bnc_dma u_dma (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_users         (users),
      .i_wr_req_valid  (dma_wr_req_valid),
      .o_wr_req_ready  (dma_wr_req_ready),
      .i_wr_req        (dma_wr_req),
      .i_wr_data_valid (dma_wr_data_valid),
      .o_wr_data_ready (dma_wr_data_ready),
      .i_wr_data       (dma_wr_data),
      .i_rd_req_valid  (dma_rd_req_valid),
      .o_rd_req_ready  (dma_rd_req_ready),
      .i_rd_req        (dma_rd_req),
      .o_rd_data_valid (dma_rd_data_valid),
      .i_rd_data_ready (dma_rd_data_ready),
      .o_rd_data       (dma_rd_data),
      .o_done_valid    (dma_done_valid),
      .o_done          (dma_done),
      .o_m_axi_awvalid (o_m_axi_awvalid),
      .i_m_axi_awready (i_m_axi_awready),
      .o_m_axi_awid    (o_m_axi_awid),
      .o_m_axi_awaddr  (o_m_axi_awaddr),
      .o_m_axi_awlen   (o_m_axi_awlen),
      .o_m_axi_awsize  (o_m_axi_awsize),
      .o_m_axi_awburst (o_m_axi_awburst),
      .o_m_axi_awcache (o_m_axi_awcache),
      .o_m_axi_awprot  (o_m_axi_awprot),
      .o_m_axi_wvalid  (o_m_axi_wvalid),
      .i_m_axi_wready  (i_m_axi_wready),
      .o_m_axi_wdata   (o_m_axi_wdata),
      .o_m_axi_wstrb   (o_m_axi_wstrb),
      .o_m_axi_wlast   (o_m_axi_wlast),
      .i_m_axi_bvalid  (i_m_axi_bvalid),
      .o_m_axi_bready  (o_m_axi_bready),
      .i_m_axi_bid     (i_m_axi_bid),
      .i_m_axi_bresp   (i_m_axi_bresp),
      .o_m_axi_arvalid (o_m_axi_arvalid),
      .i_m_axi_arready (i_m_axi_arready),
      .o_m_axi_arid    (o_m_axi_arid),
      .o_m_axi_araddr  (o_m_axi_araddr),
      .o_m_axi_arlen   (o_m_axi_arlen),
      .o_m_axi_arsize  (o_m_axi_arsize),
      .o_m_axi_arburst (o_m_axi_arburst),
      .o_m_axi_arcache (o_m_axi_arcache),
      .o_m_axi_arprot  (o_m_axi_arprot),
      .i_m_axi_rvalid  (i_m_axi_rvalid),
      .o_m_axi_rready  (o_m_axi_rready),
      .i_m_axi_rid     (i_m_axi_rid),
      .i_m_axi_rdata   (i_m_axi_rdata),
      .i_m_axi_rresp   (i_m_axi_rresp),
      .i_m_axi_rlast   (i_m_axi_rlast)
  );

endmodule
