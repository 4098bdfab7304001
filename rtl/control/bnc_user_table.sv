module bnc_user_table
  import bnc_pkg::*;
  import bnc_control_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_write,
    input  logic        [          6:0] i_word,
    input  logic        [         31:0] i_wdata,
    input  logic        [          6:0] i_rd_word,
    output logic        [         31:0] o_rd_data,
    input  logic                        i_slot_drops_write,
    input  user_t                       i_slot_drops_user,
    input  user_t                       i_rd_slot_drops_user,
    output logic        [         31:0] o_rd_slot_drops,
    input  logic                        i_compl,
    input  completion_t                 i_compl_data,
    output user_cfg_t   [NUM_USERS-1:0] o_users
);

  localparam int COUNT_W = 16;
  localparam int WORD_CTRL = 0;
  localparam int WORD_BASE_LO = 1;
  localparam int WORD_BASE_HI = 2;
  localparam int WORD_LIMIT_LO = 3;
  localparam int WORD_LIMIT_HI = 4;
  localparam int WORD_BUDGET = 5;
  localparam int WORD_ERRORS0 = 6;
  localparam int WORD_ERRORS1 = 7;

  typedef logic [COUNT_W-1:0] count_t;

  user_cfg_t [NUM_USERS-1:0] users_r;
  count_t [NUM_USERS-1:0] decode_fail_r;
  count_t [NUM_USERS-1:0] drops_r;
  count_t [NUM_USERS-1:0] window_r;
  count_t [NUM_USERS-1:0] axi_errors_r;
  count_t [NUM_USERS-1:0] slot_drops_r;
  user_t user;
  logic [2:0] word;
  user_t rd_user;
  logic [2:0] rd_word;
  logic clear0;
  logic clear1;
  count_t add_decode_fail;
  count_t add_drops;
  count_t add_window;
  count_t add_axi_errors;
  count_t add_slot_drops;

  function automatic count_t saturate_add(count_t base, count_t increment);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + {1'b0, increment};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  assign user = i_word[6:3];
  assign word = i_word[2:0];
  assign rd_user = i_rd_word[6:3];
  assign rd_word = i_rd_word[2:0];

  // configuration words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_USERS; index++) begin
        users_r[index] <= '0;
        users_r[index].budget <= BUDGET_OFF;
      end
    end else if (i_write) begin
      case (word)
        3'(WORD_CTRL): begin
          users_r[user].enable <= i_wdata[0];
          users_r[user].quota  <= i_wdata[16+:QUOTA_W];
        end
        3'(WORD_BASE_LO): users_r[user].window_base[31:0] <= i_wdata;
        3'(WORD_BASE_HI): users_r[user].window_base[ADDR_W-1:32] <= i_wdata[ADDR_W-33:0];
        3'(WORD_LIMIT_LO): users_r[user].window_limit[31:0] <= i_wdata;
        3'(WORD_LIMIT_HI): users_r[user].window_limit[ADDR_W-1:32] <= i_wdata[ADDR_W-33:0];
        3'(WORD_BUDGET): users_r[user].budget <= i_wdata[23:0];
        default: ;
      endcase
    end
  end

  // error counters from completions
  assign clear0 = i_write && word == 3'(WORD_ERRORS0);
  assign clear1 = i_write && word == 3'(WORD_ERRORS1);
  assign add_decode_fail = i_compl ? COUNT_W'(i_compl_data.decode_fail) : '0;
  assign add_drops = i_compl ? i_compl_data.drop_count : '0;
  assign add_window = i_compl ? COUNT_W'(i_compl_data.window_count) : '0;
  assign add_axi_errors = i_compl ?
      COUNT_W'(i_compl_data.read_error_count) + COUNT_W'(i_compl_data.write_error_count) : '0;
  assign add_slot_drops = i_compl ? COUNT_W'(i_compl_data.slot_drop_count) : '0;

  // A clear and a completion in one cycle leave the completion's counts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_fail_r <= '0;
      drops_r <= '0;
      window_r <= '0;
      axi_errors_r <= '0;
      slot_drops_r <= '0;
    end else begin
      for (int index = 0; index < NUM_USERS; index++) begin
        if (clear0 && user == user_t'(index)) begin
          decode_fail_r[index] <= (i_compl_data.user == user_t'(index)) ? add_decode_fail : '0;
          drops_r[index] <= (i_compl_data.user == user_t'(index)) ? add_drops : '0;
        end else if (i_compl && i_compl_data.user == user_t'(index)) begin
          decode_fail_r[index] <= saturate_add(decode_fail_r[index], add_decode_fail);
          drops_r[index] <= saturate_add(drops_r[index], add_drops);
        end
        if (clear1 && user == user_t'(index)) begin
          window_r[index] <= (i_compl_data.user == user_t'(index)) ? add_window : '0;
          axi_errors_r[index] <= (i_compl_data.user == user_t'(index)) ? add_axi_errors : '0;
        end else if (i_compl && i_compl_data.user == user_t'(index)) begin
          window_r[index] <= saturate_add(window_r[index], add_window);
          axi_errors_r[index] <= saturate_add(axi_errors_r[index], add_axi_errors);
        end
        if (i_slot_drops_write && i_slot_drops_user == user_t'(index)) begin
          slot_drops_r[index] <= (i_compl_data.user == user_t'(index)) ? add_slot_drops : '0;
        end else if (i_compl && i_compl_data.user == user_t'(index)) begin
          slot_drops_r[index] <= saturate_add(slot_drops_r[index], add_slot_drops);
        end
      end
    end
  end

  // read back
  always_comb begin
    case (rd_word)
      3'(WORD_CTRL): o_rd_data = {6'b0, users_r[rd_user].quota, 15'b0, users_r[rd_user].enable};
      3'(WORD_BASE_LO): o_rd_data = users_r[rd_user].window_base[31:0];
      3'(WORD_BASE_HI): o_rd_data = 32'(users_r[rd_user].window_base[ADDR_W-1:32]);
      3'(WORD_LIMIT_LO): o_rd_data = users_r[rd_user].window_limit[31:0];
      3'(WORD_LIMIT_HI): o_rd_data = 32'(users_r[rd_user].window_limit[ADDR_W-1:32]);
      3'(WORD_BUDGET): o_rd_data = 32'(users_r[rd_user].budget);
      3'(WORD_ERRORS0): o_rd_data = {drops_r[rd_user], decode_fail_r[rd_user]};
      default: o_rd_data = {axi_errors_r[rd_user], window_r[rd_user]};
    endcase
  end

  assign o_rd_slot_drops = 32'(slot_drops_r[i_rd_slot_drops_user]);

  logic unused_compl;

  assign unused_compl = ^{i_compl_data.tag, i_compl_data.status, i_compl_data.frame_id,
                          i_compl_data.num_cw, i_compl_data.crc_pass, i_compl_data.passes,
                          i_compl_data.overflow_count, i_compl_data.invalid_reason,
                          i_compl_data.harq_valid, i_compl_data.data_valid,
                          i_compl_data.input_error, i_compl_data.first_pass_time,
                          i_compl_data.done_time, i_compl_data.extra_passes};
  assign o_users = users_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(clear0 && clear1));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && i_slot_drops_write));

endmodule
