module bnc_chest_noise
  import bnc_pkg::*;
  import bnc_front_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic [      ENERGY_W-1:0] i_energy,
    input  logic [NOISE_WEIGHT_W-1:0] i_weight,
    output logic                      o_valid,
    output logic [   NOISE_VAR_W-1:0] o_noise_var
);

  localparam int DIVISOR_W = NOISE_WEIGHT_W;
  localparam int DIVIDEND_W = ENERGY_W + 2;
  localparam int QUOTIENT_W = NOISE_VAR_W;
  localparam int STEP_W = $clog2(QUOTIENT_W + 1);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_SETUP,
    STATE_DIVIDE
  } state_e;

  state_e state_r;
  logic [ENERGY_W-1:0] energy_r;
  logic [DIVISOR_W-1:0] divisor_r;
  logic [DIVIDEND_W-1:0] dividend;
  logic [QUOTIENT_W-1:0] low_r;
  logic [DIVISOR_W:0] remainder_r;
  logic [DIVISOR_W:0] shifted;
  logic [STEP_W-1:0] step_r;
  logic valid_r;
  logic [NOISE_VAR_W-1:0] noise_var_r;

  // noise_var = 16 energy / (4 weight), long division with the quotient saturated to 32 bits
  assign dividend = DIVIDEND_W'(energy_r) << 2;
  assign shifted  = {remainder_r[DIVISOR_W-1:0], low_r[QUOTIENT_W-1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      valid_r <= 1'b0;
      step_r  <= '0;
    end else begin
      valid_r <= 1'b0;
      case (state_r)
        STATE_SETUP: begin
          if (divisor_r == '0 || dividend[DIVIDEND_W-1:QUOTIENT_W] >= (DIVIDEND_W - QUOTIENT_W)'(divisor_r)) begin
            valid_r <= 1'b1;
            state_r <= STATE_IDLE;
          end else begin
            state_r <= STATE_DIVIDE;
            step_r  <= '0;
          end
        end
        STATE_DIVIDE: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(QUOTIENT_W - 1)) begin
            valid_r <= 1'b1;
            state_r <= STATE_IDLE;
          end
        end
        default: ;
      endcase
      if (i_start) begin
        state_r <= STATE_SETUP;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      energy_r  <= i_energy;
      divisor_r <= i_weight;
    end
    case (state_r)
      STATE_SETUP: begin
        low_r <= dividend[QUOTIENT_W-1:0];
        remainder_r <= (DIVISOR_W + 1)'(dividend[DIVIDEND_W-1:QUOTIENT_W]);
        // no weight gives 0, a saturated quotient all ones; the division shifts the ones out
        noise_var_r <= (divisor_r == '0) ? '0 : '1;
      end
      STATE_DIVIDE: begin
        low_r <= low_r << 1;
        if (shifted >= (DIVISOR_W + 1)'(divisor_r)) begin
          remainder_r <= shifted - (DIVISOR_W + 1)'(divisor_r);
          noise_var_r <= {noise_var_r[QUOTIENT_W-2:0], 1'b1};
        end else begin
          remainder_r <= shifted;
          noise_var_r <= {noise_var_r[QUOTIENT_W-2:0], 1'b0};
        end
      end
      default: ;
    endcase
  end

  assign o_valid = valid_r;
  assign o_noise_var = noise_var_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == STATE_IDLE);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_DIVIDE |-> remainder_r < (DIVISOR_W + 1)'(divisor_r));

endmodule
