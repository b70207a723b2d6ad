// Port bundle of the transmit packer for the unit testbench.

interface packer_if #(
    parameter int LANES = 16
) (
    input logic clk
);

  localparam int SEGMENTS = LANES / 2;
  localparam int OUT_BITS = (LANES >= 16) ? 1888 : 512;  // flit or beat register

  logic                    rst_n;
  logic                    s_tx_valid;
  logic                    s_tx_ready;
  logic [SEGMENTS*256-1:0] s_tx_data;
  logic [    SEGMENTS-1:0] s_tx_seg_valid;
  logic [    SEGMENTS-1:0] s_tx_start;
  logic [    SEGMENTS-1:0] s_tx_end;
  logic [  SEGMENTS*3-1:0] s_tx_offset;
  logic [  SEGMENTS*3-1:0] s_tx_empty;
  logic [  SEGMENTS*2-1:0] s_tx_class;
  logic [  SEGMENTS*8-1:0] s_tx_length;
  logic [             2:0] credit_ready;
  logic [             2:0] credit_pool;
  logic                    link_active;
  logic                    link_reset;
  logic                    row_free;
  logic                    tx_run;
  logic                    tx_slot_start;
  logic                    tx_slot_end;
  logic [             3:0] tx_share;
  logic [             1:0] tx_width;
  logic                    slot_new;
  logic                    accept;
  logic [    OUT_BITS-1:0] flit_words;
  logic [             5:0] flit_count;
  logic                    share_valid;
  logic [             3:0] share;
  logic                    flit_done;
  logic [             1:0] beat;
  logic                    beat_done;
  logic                    beat_early;

endinterface
