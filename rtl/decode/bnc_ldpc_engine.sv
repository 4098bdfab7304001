module bnc_ldpc_engine
  import bnc_pkg::*;
  import bnc_decode_pkg::*;
  import bnc_ldpc_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input code_write_t i_code_write,
    input logic [CRC_W-1:0] i_crc_poly,
    input logic i_load_valid,
    output logic o_load_ready,
    input load_beat_t i_load,
    output logic o_result_valid,
    input logic i_result_ready,
    output decode_result_t o_result,
    output logic o_done_valid,
    output engine_done_t o_done,
    output logic o_wr_req_valid,
    input logic i_wr_req_ready,
    output dma_req_t o_wr_req,
    output logic o_wr_data_valid,
    input logic i_wr_data_ready,
    output dma_wdata_t o_wr_data,
    output logic o_extrinsic_valid,
    input logic i_extrinsic_ready,
    output extrinsic_beat_t o_extrinsic,
    output logic o_writeback_valid,
    input logic i_writeback_ready,
    output writeback_beat_t o_writeback,
    input logic i_abort_valid,
    input job_t i_abort_job
);

  logic rst_n;

  // reset, registered once for the unit
  bnc_reset_stage u_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (rst_n)
  );

  // Ready outputs are gated by a reset copy of their own, so that they do not
  // wait for the unit's reset tree.
  logic port_rst_n;

  bnc_reset_stage u_port_reset_stage (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_rst_n (port_rst_n)
  );

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ITER_W-1:0] iterations;
    logic              dropped;
  } finished_t;

  // banks
  logic [BANKS-1:0] busy_r;
  logic [BANKS-1:0] busy_nxt;
  logic [BANKS-1:0] aborted_r;
  logic [BANKS-1:0] aborted;
  logic abort_valid_r;
  job_t abort_job_r;
  decode_cmd_t [BANKS-1:0] bank_cmd_r;
  code_header_t [BANKS-1:0] bank_header_r;
  logic [BANKS-1:0][CODE_W-1:0] bank_code_r;
  logic [BANK_W-1:0] free_bank;
  logic any_free;

  // loading
  logic load;
  logic load_first;
  logic load_open_r;
  logic load_open_nxt;
  logic load_ready_r;
  logic [CRC_W-1:0] crc_poly_r;
  logic [BANK_W-1:0] load_bank_r;
  logic [BANK_W-1:0] load_bank;
  logic load_we_r;
  logic [BANK_W-1:0] load_wbank_r;
  logic [COLUMN_ID_W-1:0] load_column_r;
  column_t load_data_r;
  code_header_t [NUM_CODES-1:0] headers;

  // queues between loading, decoding and draining
  logic ready_push_ready;
  logic ready_valid;
  logic [BANK_W-1:0] ready_bank;
  logic start_ready;
  logic finish_valid;
  finished_t finish;
  logic finished_push_ready;
  logic [$clog2(BANKS+1)-1:0] ready_count;
  logic [$clog2(BANKS+1)-1:0] finished_count;
  logic finished_valid;
  finished_t finished;
  logic drain_ready;
  logic free_valid;
  logic [BANK_W-1:0] free_bank_done;

  // core and drain ports
  logic table_read;
  logic [CODE_W-1:0] table_code;
  logic [INDEX_W-1:0] table_index;
  circulant_t table_circulant;
  logic decode_re;
  logic [BANK_W-1:0] decode_rbank;
  logic [COLUMN_ID_W-1:0] decode_rcolumn;
  column_t decode_rdata;
  logic decode_we;
  logic [BANK_W-1:0] decode_wbank;
  logic [COLUMN_ID_W-1:0] decode_wcolumn;
  column_t decode_wdata;
  logic drain_read;
  logic [BANK_W-1:0] drain_bank;
  logic [COLUMN_ID_W-1:0] drain_column;
  column_t drain_app;
  column_t drain_input;

  bnc_ldpc_code_table u_code_table (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_code_write(i_code_write),
      .o_headers   (headers),
      .i_read      (table_read),
      .i_read_code (table_code),
      .i_read_index(table_index),
      .o_circulant (table_circulant)
  );

  // bank allocation
  always_comb begin
    free_bank = '0;
    any_free  = 1'b0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (!busy_r[bank]) begin
        free_bank = BANK_W'(bank);
        any_free  = 1'b1;
      end
    end
  end

  // The load ready at the port is a register formed from the next bank
  // state, because busy_r also drives the load enables.
  assign load = i_load_valid && rst_n && (load_open_r || any_free);
  assign load_first = load && !load_open_r;
  assign load_bank = load_open_r ? load_bank_r : free_bank;

  // the abort is registered so that no path runs from it to an output; it
  // acts on every pass held in the next cycle, a first beat included
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      abort_valid_r <= 1'b0;
    end else begin
      abort_valid_r <= i_abort_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    abort_job_r <= i_abort_job;
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      aborted[bank] = aborted_r[bank] ||
          (abort_valid_r && busy_r[bank] && bank_cmd_r[bank].job == abort_job_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r <= '0;
      aborted_r <= '0;
      load_open_r <= 1'b0;
      load_we_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      aborted_r <= aborted;
      if (free_valid) begin
        aborted_r[free_bank_done] <= 1'b0;
      end
      if (load_first) begin
        aborted_r[free_bank] <= i_load.drop || (abort_valid_r && i_load.cmd.job == abort_job_r);
      end
      load_open_r <= load_open_nxt;
      load_we_r   <= load;
    end
  end

  always_comb begin
    busy_nxt = busy_r;
    if (free_valid) begin
      busy_nxt[free_bank_done] = 1'b0;
    end
    if (load_first) begin
      busy_nxt[free_bank] = 1'b1;
    end
  end

  assign load_open_nxt = load ? !i_load.last : load_open_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      load_ready_r <= 1'b1;
    end else begin
      load_ready_r <= load_open_nxt || !(&busy_nxt);
    end
  end

  assign o_load_ready = port_rst_n && load_ready_r;

  always_ff @(posedge i_clk) begin
    if (load_first) begin
      load_bank_r <= free_bank;
      bank_cmd_r[free_bank] <= i_load.cmd;
      bank_code_r[free_bank] <= i_load.cmd.code;
      bank_header_r[free_bank] <= headers[i_load.cmd.code];
    end
  end

  // loaded columns; lanes at and above the lift are never used
  always_ff @(posedge i_clk) begin
    if (load) begin
      load_wbank_r  <= load_bank;
      load_column_r <= i_load.column;
      load_data_r   <= i_load.app;
    end
  end

  bnc_fifo #(
      .WIDTH  (BANK_W),
      .DEPTH  (BANKS),
      .USE_RAM(1'b0)
  ) u_ready (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(load && i_load.last),
      .o_push_ready(ready_push_ready),
      .i_push_data (load_bank),
      .o_pop_valid (ready_valid),
      .i_pop_ready (start_ready),
      .o_pop_data  (ready_bank),
      .o_count     (ready_count)
  );

  bnc_ldpc_banks u_banks (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_load_we       (load_we_r),
      .i_load_bank     (load_wbank_r),
      .i_load_column   (load_column_r),
      .i_load_data     (load_data_r),
      .i_decode_re     (decode_re),
      .i_decode_rbank  (decode_rbank),
      .i_decode_rcolumn(decode_rcolumn),
      .o_decode_rdata  (decode_rdata),
      .i_decode_we     (decode_we),
      .i_decode_wbank  (decode_wbank),
      .i_decode_wcolumn(decode_wcolumn),
      .i_decode_wdata  (decode_wdata),
      .i_drain_re      (drain_read),
      .i_drain_bank    (drain_bank),
      .i_drain_column  (drain_column),
      .o_drain_app     (drain_app),
      .o_drain_input   (drain_input)
  );

  // decoding
  bnc_ldpc_core u_core (
      .i_clk                 (i_clk),
      .i_rst_n               (rst_n),
      .i_start_valid         (ready_valid),
      .o_start_ready         (start_ready),
      .i_start_bank          (ready_bank),
      .i_start_code          (bank_code_r[ready_bank]),
      .i_start_circulants    (bank_header_r[ready_bank].circulants),
      .i_start_max_iterations(bank_header_r[ready_bank].max_iterations),
      .i_start_lift          (bank_header_r[ready_bank].lift),
      .o_table_read          (table_read),
      .o_table_code          (table_code),
      .o_table_index         (table_index),
      .i_table_circulant     (table_circulant),
      .o_decode_re           (decode_re),
      .o_decode_rbank        (decode_rbank),
      .o_decode_rcolumn      (decode_rcolumn),
      .i_decode_rdata        (decode_rdata),
      .o_decode_we           (decode_we),
      .o_decode_wbank        (decode_wbank),
      .o_decode_wcolumn      (decode_wcolumn),
      .o_decode_wdata        (decode_wdata),
      .i_bank_aborted        (aborted),
      .o_finish_valid        (finish_valid),
      .o_finish_bank         (finish.bank),
      .o_finish_iterations   (finish.iterations),
      .o_finish_dropped      (finish.dropped)
  );

  bnc_fifo #(
      .WIDTH  ($bits(finished_t)),
      .DEPTH  (BANKS),
      .USE_RAM(1'b0)
  ) u_finished (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(finish_valid),
      .o_push_ready(finished_push_ready),
      .i_push_data (finish),
      .o_pop_valid (finished_valid),
      .i_pop_ready (drain_ready),
      .o_pop_data  (finished),
      .o_count     (finished_count)
  );

  // The polynomial is registered, so that the CRC step sees no input path. It
  // changes only while both engines are idle.
  always_ff @(posedge i_clk) begin
    crc_poly_r <= i_crc_poly;
  end

  // outputs
  bnc_ldpc_drain #(
      .ENGINE(ENGINE)
  ) u_drain (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_crc_poly        (crc_poly_r),
      .i_start_valid     (finished_valid),
      .o_start_ready     (drain_ready),
      .i_start_bank      (finished.bank),
      .i_start_cmd       (bank_cmd_r[finished.bank]),
      .i_start_rows      (bank_header_r[finished.bank].rows),
      .i_start_columns   (bank_header_r[finished.bank].columns),
      .i_start_lift      (bank_header_r[finished.bank].lift),
      .i_start_iterations(finished.iterations),
      .i_start_dropped   (finished.dropped),
      .i_bank_aborted    (aborted),
      .i_abort_valid     (i_abort_valid),
      .i_abort_job       (i_abort_job),
      .o_read            (drain_read),
      .o_read_bank       (drain_bank),
      .o_read_column     (drain_column),
      .i_read_app        (drain_app),
      .i_read_input      (drain_input),
      .o_wr_req_valid    (o_wr_req_valid),
      .i_wr_req_ready    (i_wr_req_ready),
      .o_wr_req          (o_wr_req),
      .o_wr_data_valid   (o_wr_data_valid),
      .i_wr_data_ready   (i_wr_data_ready),
      .o_wr_data         (o_wr_data),
      .o_writeback_valid (o_writeback_valid),
      .i_writeback_ready (i_writeback_ready),
      .o_writeback       (o_writeback),
      .o_extrinsic_valid (o_extrinsic_valid),
      .i_extrinsic_ready (i_extrinsic_ready),
      .o_extrinsic       (o_extrinsic),
      .o_result_valid    (o_result_valid),
      .i_result_ready    (i_result_ready),
      .o_result          (o_result),
      .o_done_valid      (o_done_valid),
      .o_done            (o_done),
      .o_free_valid      (free_valid),
      .o_free_bank       (free_bank_done)
  );

  // assertions
  assert property (@(posedge i_clk) disable iff (!rst_n) o_load_ready == (load_open_r || any_free));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_load_valid && !o_load_ready |=> $stable(
      i_load_valid
  ));

  assert property (@(posedge i_clk) disable iff (!rst_n) load |-> i_load.first == load_first);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      load && !load_first |-> i_load.cmd.cw == bank_cmd_r[load_bank_r].cw);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      load |-> i_load.column < headers[i_load.cmd.code].columns);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      load && i_load.last |-> i_load.column == headers[i_load.cmd.code].columns - 1'b1);

  assert property (@(posedge i_clk) disable iff (!rst_n) load && i_load.last |-> ready_push_ready);

  assert property (@(posedge i_clk) disable iff (!rst_n) finish_valid |-> finished_push_ready);

  assert property (@(posedge i_clk) disable iff (!rst_n) free_valid |-> busy_r[free_bank_done]);

  assert property (@(posedge i_clk) disable iff (!rst_n) $countones(
      busy_r
  ) >= int'(ready_count) + int'(finished_count) + int'(load_open_r));

  assert property (@(posedge i_clk) disable iff (!rst_n)
      free_valid && load_first |-> free_bank != free_bank_done);

  assert property (@(posedge i_clk) disable iff (!rst_n)
      decode_we |-> busy_r[decode_wbank] && !(load_we_r && load_wbank_r == decode_wbank));

endmodule
