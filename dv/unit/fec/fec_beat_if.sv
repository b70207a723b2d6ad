`include "rgl_defs.vh"

interface fec_beat_tx_if #(
    parameter int LANES = 4
) (
    input logic clk
);
  logic                            rst_n;
  logic [LANES*`RGL_LANE_BITS-1:0] s_beat_data;
  logic                            s_beat_valid;
  logic [                     1:0] s_beat_index;
  logic [LANES*`RGL_LANE_BITS-1:0] m_beat_data;
  logic                            m_beat_valid;
  logic [                     1:0] m_beat_index;
endinterface

interface fec_beat_rx_if #(
    parameter int LANES = 4
) (
    input logic clk
);
  logic                            rst_n;
  logic [LANES*`RGL_LANE_BITS-1:0] s_beat_data;
  logic                            s_beat_valid;
  logic [                     1:0] s_beat_index;
  logic [LANES*`RGL_LANE_BITS-1:0] m_beat_data;
  logic                            m_beat_valid;
  logic [                     1:0] m_beat_index;
  logic [        `RGL_COUNT_W-1:0] flit_count;
  logic                            lead_valid;
  logic [                     1:0] lead_beat;
  logic [LANES*`RGL_LANE_BITS-1:0] lead_data;
  logic                            lp_valid;
  logic                            good;
  logic [           `RGL_LP_W-1:0] lp;
  logic                            ev_corrected;
  logic                            ev_bad;
endinterface
