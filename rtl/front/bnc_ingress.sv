module bnc_ingress
  import bnc_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_enable,
    input  logic [NUM_ANT-1:0] i_ant_tvalid,
    input  logic [NUM_ANT-1:0][31:0] i_ant_tdata,
    input  logic [NUM_ANT-1:0] i_ant_tuser,
    output logic [NUM_ANT-1:0] o_ant_tready,
    input  logic i_armed_valid,
    input  frame_cfg_t i_armed_cfg,
    output logic o_armed_take,
    output frame_event_t o_event,
    output logic o_pilot_valid,
    output logic [ANT_W-1:0] o_pilot_antenna,
    output sc_t o_pilot_sc,
    output iq_t o_pilot_data,
    output logic o_pilot_last,
    output frame_cfg_t o_pilot_cfg,
    output logic o_store_valid,
    output slot_t o_store_slot,
    output logic [ANT_W-1:0] o_store_antenna,
    output sc_t o_store_sc,
    output iq_t o_store_data
);

  assign o_ant_tready = '0;
  assign o_armed_take = '0;
  assign o_event = '0;
  assign o_pilot_valid = '0;
  assign o_pilot_antenna = '0;
  assign o_pilot_sc = '0;
  assign o_pilot_data = '0;
  assign o_pilot_last = '0;
  assign o_pilot_cfg = '0;
  assign o_store_valid = '0;
  assign o_store_slot = '0;
  assign o_store_antenna = '0;
  assign o_store_sc = '0;
  assign o_store_data = '0;

endmodule
