module bnc_rate_recovery
  import bnc_pkg::*;
  import bnc_decode_pkg::*;
  import bnc_rr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input user_cfg_t [NUM_USERS-1:0] i_users,
    input job_alloc_t [NUM_JOBS-1:0] i_jobs,
    input code_write_t i_code_write,
    input logic i_llr_valid,
    output logic o_llr_ready,
    input llr_beat_t i_llr,
    output logic o_cw_ready_valid,
    output cw_ready_t o_cw_ready,
    input logic i_decode_valid,
    output logic o_decode_ready,
    input decode_cmd_t i_decode,
    output logic [NUM_ENGINES-1:0] o_load_valid,
    input logic [NUM_ENGINES-1:0] i_load_ready,
    output load_beat_t [NUM_ENGINES-1:0] o_load,
    input logic [NUM_ENGINES-1:0] i_engine_done_valid,
    input engine_done_t [NUM_ENGINES-1:0] i_engine_done,
    input logic [NUM_ENGINES-1:0] i_writeback_valid,
    output logic [NUM_ENGINES-1:0] o_writeback_ready,
    input writeback_beat_t [NUM_ENGINES-1:0] i_writeback,
    output logic o_harq_rd_req_valid,
    input logic i_harq_rd_req_ready,
    output dma_req_t o_harq_rd_req,
    input logic i_harq_rd_data_valid,
    output logic o_harq_rd_data_ready,
    input dma_rdata_t i_harq_rd_data,
    output logic o_harq_wr_req_valid,
    input logic i_harq_wr_req_ready,
    output dma_req_t o_harq_wr_req,
    output logic o_harq_wr_data_valid,
    input logic i_harq_wr_data_ready,
    output dma_wdata_t o_harq_wr_data,
    input logic i_abort_valid,
    input job_t i_abort_job
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  localparam int RECORD_DEPTH = 8;
  localparam int STAGE_COUNT_W = $clog2(ROWS_MAX + 1);

  code_header_t [NUM_CODES-1:0] headers;

  // intake to flush
  logic record_push;
  beat_record_t record_in;
  logic record_push_ready;
  logic record_valid;
  logic record_pop;
  logic record_taken;
  beat_record_t record_head;
  logic [$clog2(RECORD_DEPTH+1)-1:0] record_count;
  logic [NUM_JOBS-1:0] dead;

  // pages
  logic [LLR_LANES-1:0] charge_valid;
  user_t [LLR_LANES-1:0] charge_user;
  logic [LLR_LANES-1:0][PAGE_COUNT_W-1:0] charge_pages;
  logic release_valid;
  user_t release_user;
  logic [PAGE_COUNT_W-1:0] release_pages;
  logic [NUM_USERS-1:0][PAGE_TOTAL_W-1:0] user_pages;
  logic [PAGE_TOTAL_W-1:0] pool_free;
  logic [STAGE_COUNT_W-1:0] stage_count;
  page_t [ROWS_MAX-1:0] stage_pages;
  logic [STAGE_COUNT_W-1:0] take_count;
  job_t take_job;
  logic free_valid;
  page_t free_page;
  user_t free_user;
  logic scan_valid;
  job_t scan_job;
  user_t scan_user;
  logic reading_valid;
  job_t reading_job;
  logic [LLR_PAGES-1:0] owner_valid;
  job_t [LLR_PAGES-1:0] owner_job;

  // llr memory
  logic [LLR_BANKS-1:0] write;
  bank_addr_t [LLR_BANKS-1:0] write_addr;
  llr_word_t [LLR_BANKS-1:0] write_data;
  logic read_valid;
  logic [LLR_BANK_W-1:0] read_bank;
  bank_addr_t read_addr;
  logic read_grant;
  logic read_data_valid;
  llr_word_t read_data;

  // flush to loader
  logic link_valid;
  page_t link_page;
  page_t link_next;
  logic entry_valid;
  cw_t entry_cw;
  cw_entry_t entry;
  logic discard_valid;
  logic discard_ready;
  discard_cmd_t discard;

  // loader to combine
  logic clear;
  logic prior_valid;
  logic [COMBINE_WORD_W-1:0] prior_index;
  logic [AXI_DATA_W-1:0] prior_data;
  logic chunk_valid;
  logic chunk_ready;
  llr_word_t chunk_data;
  logic [POSITION_W:0] chunk_count;
  position_t chunk_position;
  position_t ncb;
  logic fill_idle;
  logic emit_start;
  decode_cmd_t emit_cmd;
  logic emit_drop;
  logic [5:0] emit_columns;
  logic [LIFT_W-1:0] emit_lift;
  logic emit_busy;
  harq_range_t [2:0] write_ranges;

  bnc_rr_code_table u_code_table (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_code_write(i_code_write),
      .o_headers   (headers)
  );

  bnc_rr_gather #(
      .RECORD_DEPTH(RECORD_DEPTH)
  ) u_gather (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_block_rst_n (i_rst_n),
      .i_users       (i_users),
      .i_jobs        (i_jobs),
      .i_llr_valid   (i_llr_valid),
      .o_llr_ready   (o_llr_ready),
      .i_llr         (i_llr),
      .i_abort_valid (i_abort_valid),
      .i_abort_job   (i_abort_job),
      .i_user_pages  (user_pages),
      .i_pool_free   (pool_free),
      .o_charge_valid(charge_valid),
      .o_charge_user (charge_user),
      .o_charge_pages(charge_pages),
      .o_record_valid(record_push),
      .o_record      (record_in),
      .i_record_count(record_count),
      .i_record_pop  (record_taken),
      .o_dead        (dead)
  );

  assign record_taken = record_valid && record_pop;

  bnc_fifo #(
      .WIDTH  ($bits(beat_record_t)),
      .DEPTH  (RECORD_DEPTH),
      .USE_RAM(1'b1)
  ) u_records (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(record_push),
      .o_push_ready(record_push_ready),
      .i_push_data (record_in),
      .o_pop_valid (record_valid),
      .i_pop_ready (record_pop),
      .o_pop_data  (record_head),
      .o_count     (record_count)
  );

  bnc_rr_flush u_flush (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_record_valid  (record_valid),
      .o_record_ready  (record_pop),
      .i_record        (record_head),
      .i_stage_count   (stage_count),
      .i_stage_pages   (stage_pages),
      .o_take_count    (take_count),
      .o_take_job      (take_job),
      .o_release_valid (release_valid),
      .o_release_user  (release_user),
      .o_release_pages (release_pages),
      .o_scan_valid    (scan_valid),
      .o_scan_job      (scan_job),
      .o_scan_user     (scan_user),
      .o_write         (write),
      .o_write_addr    (write_addr),
      .o_write_data    (write_data),
      .o_link_valid    (link_valid),
      .o_link_page     (link_page),
      .o_link_next     (link_next),
      .o_entry_valid   (entry_valid),
      .o_entry_cw      (entry_cw),
      .o_entry         (entry),
      .o_cw_ready_valid(o_cw_ready_valid),
      .o_cw_ready      (o_cw_ready),
      .o_discard_valid (discard_valid),
      .i_discard_ready (discard_ready),
      .o_discard       (discard),
      .i_owner_valid   (owner_valid),
      .i_owner_job     (owner_job)
  );

  bnc_rr_pages u_pages (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_charge_valid (charge_valid),
      .i_charge_user  (charge_user),
      .i_charge_pages (charge_pages),
      .i_release_valid(release_valid),
      .i_release_user (release_user),
      .i_release_pages(release_pages),
      .o_user_pages   (user_pages),
      .o_pool_free    (pool_free),
      .o_stage_count  (stage_count),
      .o_stage_pages  (stage_pages),
      .i_take_count   (take_count),
      .i_take_job     (take_job),
      .i_free_valid   (free_valid),
      .i_free_page    (free_page),
      .i_free_user    (free_user),
      .i_scan_valid   (scan_valid),
      .i_scan_job     (scan_job),
      .i_scan_user    (scan_user),
      .i_reading_valid(reading_valid),
      .i_reading_job  (reading_job),
      .o_owner_valid  (owner_valid),
      .o_owner_job    (owner_job)
  );

  bnc_rr_llr_mem u_llr_mem (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_write          (write),
      .i_write_addr     (write_addr),
      .i_write_data     (write_data),
      .i_read_valid     (read_valid),
      .i_read_bank      (read_bank),
      .i_read_addr      (read_addr),
      .o_read_grant     (read_grant),
      .o_read_data_valid(read_data_valid),
      .o_read_data      (read_data)
  );

  bnc_rr_loader u_loader (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_block_rst_n       (i_rst_n),
      .i_headers           (headers),
      .i_dead              (dead),
      .i_decode_valid      (i_decode_valid),
      .o_decode_ready      (o_decode_ready),
      .i_decode            (i_decode),
      .i_discard_valid     (discard_valid),
      .o_discard_ready     (discard_ready),
      .i_discard           (discard),
      .i_entry_valid       (entry_valid),
      .i_entry_cw          (entry_cw),
      .i_entry             (entry),
      .i_link_valid        (link_valid),
      .i_link_page         (link_page),
      .i_link_next         (link_next),
      .o_read_valid        (read_valid),
      .o_read_bank         (read_bank),
      .o_read_addr         (read_addr),
      .i_read_grant        (read_grant),
      .i_read_data_valid   (read_data_valid),
      .i_read_data         (read_data),
      .o_free_valid        (free_valid),
      .o_free_page         (free_page),
      .o_free_user         (free_user),
      .o_reading_valid     (reading_valid),
      .o_reading_job       (reading_job),
      .i_write_ranges      (write_ranges),
      .o_harq_rd_req_valid (o_harq_rd_req_valid),
      .i_harq_rd_req_ready (i_harq_rd_req_ready),
      .o_harq_rd_req       (o_harq_rd_req),
      .i_harq_rd_data_valid(i_harq_rd_data_valid),
      .o_harq_rd_data_ready(o_harq_rd_data_ready),
      .i_harq_rd_data      (i_harq_rd_data),
      .o_clear             (clear),
      .o_prior_valid       (prior_valid),
      .o_prior_index       (prior_index),
      .o_prior_data        (prior_data),
      .o_chunk_valid       (chunk_valid),
      .i_chunk_ready       (chunk_ready),
      .o_chunk_data        (chunk_data),
      .o_chunk_count       (chunk_count),
      .o_chunk_position    (chunk_position),
      .o_ncb               (ncb),
      .i_fill_idle         (fill_idle),
      .o_emit_start        (emit_start),
      .o_emit_cmd          (emit_cmd),
      .o_emit_drop         (emit_drop),
      .o_emit_columns      (emit_columns),
      .o_emit_lift         (emit_lift),
      .i_emit_busy         (emit_busy),
      .i_owner_valid       (owner_valid),
      .i_owner_job         (owner_job)
  );

  bnc_rr_combine u_combine (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_block_rst_n   (i_rst_n),
      .i_clear         (clear),
      .i_prior_valid   (prior_valid),
      .i_prior_index   (prior_index),
      .i_prior_data    (prior_data),
      .i_chunk_valid   (chunk_valid),
      .o_chunk_ready   (chunk_ready),
      .i_chunk_data    (chunk_data),
      .i_chunk_count   (chunk_count),
      .i_chunk_position(chunk_position),
      .i_ncb           (ncb),
      .o_fill_idle     (fill_idle),
      .i_emit_start    (emit_start),
      .i_emit_cmd      (emit_cmd),
      .i_emit_drop     (emit_drop),
      .i_emit_columns  (emit_columns),
      .i_emit_lift     (emit_lift),
      .o_emit_busy     (emit_busy),
      .i_dead          (dead),
      .o_load_valid    (o_load_valid),
      .i_load_ready    (i_load_ready),
      .o_load          (o_load)
  );

  bnc_rr_writeback u_writeback (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_block_rst_n       (i_rst_n),
      .i_headers           (headers),
      .i_writeback_valid   (i_writeback_valid),
      .o_writeback_ready   (o_writeback_ready),
      .i_writeback         (i_writeback),
      .o_harq_wr_req_valid (o_harq_wr_req_valid),
      .i_harq_wr_req_ready (i_harq_wr_req_ready),
      .o_harq_wr_req       (o_harq_wr_req),
      .o_harq_wr_data_valid(o_harq_wr_data_valid),
      .i_harq_wr_data_ready(i_harq_wr_data_ready),
      .o_harq_wr_data      (o_harq_wr_data),
      .o_write_ranges      (write_ranges)
  );

  // the engines report their passes to the scheduler, nothing here waits for them
  logic unused_done;
  assign unused_done = ^{i_engine_done_valid, i_engine_done};

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n) !record_push || record_push_ready);

endmodule
