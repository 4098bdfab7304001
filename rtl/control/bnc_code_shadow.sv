module bnc_code_shadow
  import bnc_pkg::*;
  import bnc_control_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_write,
    input  logic         [         11:0] i_word,
    input  logic         [         31:0] i_wdata,
    input  logic                         i_ctrl_write,
    input  logic         [NUM_CODES-1:0] i_in_use,
    input  logic         [         11:0] i_rd_word,
    output logic         [         31:0] o_rd_data,
    output code_info_t   [NUM_CODES-1:0] o_codes,
    output logic         [NUM_CODES-1:0] o_valid,
    output code_result_e                 o_result,
    output code_write_t                  o_code_write,
    output logic                         o_write_dropped,
    output logic                         o_refused
);

  localparam int INDEX_W = 9;
  localparam int NNZ_W = 9;
  localparam int ROW_W = 4;
  localparam int COL_W = 6;
  localparam int SHIFT_W = 7;
  localparam int K0_W = 13;
  localparam int NCB_PRODUCT_W = COL_W + LIFT_W;

  typedef struct packed {
    logic [NNZ_W-1:0]   count;
    logic               order_ok;
    logic [ROW_W-1:0]   last_row;
    logic [COL_W-1:0]   last_column;
    logic [ROW_W-1:0]   max_row;
    logic [COL_W-1:0]   max_column;
    logic [SHIFT_W-1:0] max_shift;
  } circulant_track_t;

  logic [NUM_CODES-1:0][CODE_HEADER_STORED-1:0][31:0] header_r;
  circulant_track_t [NUM_CODES-1:0] track_r;
  logic [NUM_CODES-1:0] valid_r;
  logic [CODE_W-1:0] entry;
  logic [INDEX_W-1:0] index;
  logic is_header;
  logic is_circulant;
  logic write_accept;
  logic [ROW_W-1:0] row;
  logic [COL_W-1:0] column;
  logic [SHIFT_W-1:0] shift;
  logic ascending;
  code_write_t code_write_r;

  // command pipeline
  logic command_r;
  logic [CODE_W-1:0] command_entry_r;
  logic [1:0] command_kind_r;
  logic check_r;
  logic [CODE_W-1:0] check_entry_r;
  logic [1:0] check_kind_r;
  logic [CODE_HEADER_STORED-1:0][31:0] check_header_r;
  circulant_track_t check_track_r;
  code_result_e check_result;
  code_result_e result_r;
  logic refused_r;

  logic [4:0] rows;
  logic [5:0] columns;
  logic [LIFT_W-1:0] lift;
  logic [NNZ_W-1:0] nnz;
  logic [NCB_PRODUCT_W-1:0] ncb;
  logic [NCB_PRODUCT_W-1:0] info_bits;
  logic header_ok;

  // write decode
  assign entry = i_word[11:9];
  assign index = i_word[8:0];
  assign is_header = index[8:3] == '0;
  assign is_circulant = index[8];
  assign write_accept = i_write && !valid_r[entry];
  assign column = i_wdata[5:0];
  assign row = i_wdata[11:8];
  assign shift = i_wdata[22:16];
  assign ascending = row > track_r[entry].last_row ||
      (row == track_r[entry].last_row && column > track_r[entry].last_column);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= '0;
    end else if (write_accept && is_circulant) begin
      if (index[7:0] == '0) begin
        track_r[entry].count <= NNZ_W'(1);
        track_r[entry].order_ok <= 1'b1;
        track_r[entry].last_row <= row;
        track_r[entry].last_column <= column;
        track_r[entry].max_row <= row;
        track_r[entry].max_column <= column;
        track_r[entry].max_shift <= shift;
      end else begin
        track_r[entry].count <= track_r[entry].count + 1'b1;
        track_r[entry].last_row <= row;
        track_r[entry].last_column <= column;
        if (NNZ_W'(index[7:0]) != track_r[entry].count || !ascending) begin
          track_r[entry].order_ok <= 1'b0;
        end
        if (row > track_r[entry].max_row) begin
          track_r[entry].max_row <= row;
        end
        if (column > track_r[entry].max_column) begin
          track_r[entry].max_column <= column;
        end
        if (shift > track_r[entry].max_shift) begin
          track_r[entry].max_shift <= shift;
        end
      end
    end
  end

  // Headers are reset so that validation never reads an unwritten word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_r <= '0;
    end else if (write_accept && is_header && !index[2]) begin
      header_r[entry][index[1:0]] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_write_r <= '0;
    end else begin
      code_write_r.valid <= write_accept;
      if (write_accept) begin
        code_write_r.word <= i_word;
        code_write_r.data <= i_wdata;
      end
    end
  end

  // commands, latched then checked a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      command_r <= 1'b0;
      command_entry_r <= '0;
      command_kind_r <= '0;
      check_r <= 1'b0;
      check_entry_r <= '0;
      check_kind_r <= '0;
      check_header_r <= '0;
      check_track_r <= '0;
    end else begin
      command_r <= i_ctrl_write;
      if (i_ctrl_write) begin
        command_entry_r <= i_wdata[2:0];
        command_kind_r  <= i_wdata[9:8];
      end
      check_r <= command_r;
      if (command_r) begin
        check_entry_r  <= command_entry_r;
        check_kind_r   <= command_kind_r;
        check_header_r <= header_r[command_entry_r];
        check_track_r  <= track_r[command_entry_r];
      end
    end
  end

  assign rows = check_header_r[0][4:0];
  assign columns = check_header_r[0][13:8];
  assign lift = check_header_r[0][23:16];
  assign nnz = check_header_r[1][8:0];
  assign ncb = NCB_PRODUCT_W'(columns) * NCB_PRODUCT_W'(lift);
  assign info_bits = NCB_PRODUCT_W'(columns - 6'(rows)) * NCB_PRODUCT_W'(lift);

  always_comb begin
    header_ok = 1'b1;
    if (rows == '0 || rows > 5'(BG_ROWS_MAX)) begin
      header_ok = 1'b0;
    end
    if (columns <= 6'(rows) || columns > 6'(BG_COLS_MAX)) begin
      header_ok = 1'b0;
    end
    if (lift < LIFT_W'(2) || lift > LIFT_W'(LIFT_MAX)) begin
      header_ok = 1'b0;
    end
    if (nnz == '0 || nnz > NNZ_W'(BG_NNZ_MAX)) begin
      header_ok = 1'b0;
    end
    if (check_header_r[1][19:16] == '0) begin
      header_ok = 1'b0;
    end
    if (columns > 6'(rows) && info_bits <= NCB_PRODUCT_W'(CRC_W)) begin
      header_ok = 1'b0;
    end
    for (int rv = 0; rv < 4; rv++) begin
      if (NCB_PRODUCT_W'(check_header_r[2+rv/2][16*(rv%2)+:K0_W]) >= ncb) begin
        header_ok = 1'b0;
      end
    end
  end

  always_comb begin
    check_result = CODE_RESULT_OK;
    if (check_kind_r == CODE_CMD_VALIDATE) begin
      if (!header_ok) begin
        check_result = CODE_RESULT_HEADER;
      end else if (check_track_r.count != nnz) begin
        check_result = CODE_RESULT_COUNT;
      end else if (!check_track_r.order_ok) begin
        check_result = CODE_RESULT_ORDER;
      end else if (5'(check_track_r.max_row) >= rows || check_track_r.max_column >= columns ||
                   LIFT_W'(check_track_r.max_shift) >= lift) begin
        check_result = CODE_RESULT_RANGE;
      end
    end else if (check_kind_r == CODE_CMD_INVALIDATE) begin
      if (i_in_use[check_entry_r]) begin
        check_result = CODE_RESULT_IN_USE;
      end
    end else begin
      check_result = CODE_RESULT_COMMAND;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      result_r  <= CODE_RESULT_OK;
      refused_r <= 1'b0;
    end else begin
      refused_r <= 1'b0;
      if (check_r) begin
        result_r  <= check_result;
        refused_r <= check_result != CODE_RESULT_OK;
        if (check_result == CODE_RESULT_OK) begin
          valid_r[check_entry_r] <= check_kind_r == CODE_CMD_VALIDATE;
        end
      end
    end
  end

  // validation view and read back
  always_comb begin
    for (int code = 0; code < NUM_CODES; code++) begin
      o_codes[code].valid = valid_r[code];
      o_codes[code].rows = header_r[code][0][4:0];
      o_codes[code].columns = header_r[code][0][13:8];
      o_codes[code].lift = header_r[code][0][23:16];
      o_codes[code].nnz = header_r[code][1][8:0];
      o_codes[code].max_iter = header_r[code][1][19:16];
    end
  end

  assign o_rd_data = (i_rd_word[8:2] == '0) ? header_r[i_rd_word[11:9]][i_rd_word[1:0]] : '0;
  logic unused_track;

  assign unused_track = ^{check_track_r.last_row, check_track_r.last_column};
  assign o_valid = valid_r;
  assign o_result = result_r;
  assign o_code_write = code_write_r;
  assign o_write_dropped = i_write && valid_r[entry];
  assign o_refused = refused_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> is_header || is_circulant);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (command_r || check_r) |-> !i_write && !i_ctrl_write);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_use != '0 |-> (i_in_use & ~valid_r) == '0);

endmodule
