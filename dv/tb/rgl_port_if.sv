// Port bundle of one rgl_link instance, as seen by the testbench.

`ifndef TB_LANES
`define TB_LANES 16
`endif

// The default width is the build's, as the testbench classes use it.
interface rgl_port_if #(
    parameter int LANES = `TB_LANES
) (
    input bit clk
);
  localparam int SEGS = LANES / 2;

  logic                 rst_n;

  // CLIENT TRANSMIT
  logic                 s_tx_valid;
  logic                 s_tx_ready;
  logic [ SEGS*256-1:0] s_tx_data;
  logic [     SEGS-1:0] s_tx_seg_valid;
  logic [     SEGS-1:0] s_tx_start;
  logic [     SEGS-1:0] s_tx_end;
  logic [   SEGS*3-1:0] s_tx_offset;
  logic [   SEGS*3-1:0] s_tx_empty;
  logic [   SEGS*2-1:0] s_tx_class;
  logic [   SEGS*8-1:0] s_tx_length;
  logic [          2:0] s_tx_credit_ready;

  // CLIENT RECEIVE
  logic                 m_rx_valid;
  logic                 m_rx_ready;
  logic [ SEGS*256-1:0] m_rx_data;
  logic [     SEGS-1:0] m_rx_seg_valid;
  logic [     SEGS-1:0] m_rx_start;
  logic [     SEGS-1:0] m_rx_end;
  logic [   SEGS*3-1:0] m_rx_offset;
  logic [   SEGS*3-1:0] m_rx_empty;
  logic [   SEGS*2-1:0] m_rx_class;
  logic [   SEGS*8-1:0] m_rx_length;
  logic [     SEGS-1:0] m_rx_abort;
  logic                 m_rx_np_done;

  // PHY
  logic [LANES*128-1:0] phy_tx_data;
  logic                 phy_tx_valid;
  logic [LANES*128-1:0] phy_rx_data;
  logic                 phy_rx_valid;
  logic                 phy_link_up;
  logic                 phy_ready;
  logic                 phy_retrain;
  logic [    LANES-1:0] phy_lane_idle;
  logic [    LANES-1:0] phy_lane_ready;

  // REGISTERS
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [         11:0] paddr;
  logic [         31:0] pwdata;
  logic [          3:0] pstrb;
  logic [          2:0] pprot;
  logic [         31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 irq;
endinterface
