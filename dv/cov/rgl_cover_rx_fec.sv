// Cover points of the receive FEC and CRC check, bound into every instance.

`include "rgl_defs.vh"

// a misspelt name in the bind below must fail, not become an implicit net
`default_nettype none

module rgl_cover_rx_fec #(
    parameter LOCATE_BITS = 256
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 valid_r2,
    input wire  [`RGL_RS_INTERLEAVES-1:0]      interleave_fixed,
    input wire  [LOCATE_BITS-1:0]              located,
    input wire  [`RGL_RS_INTERLEAVES-1:0]      syndrome0,
    input wire  [`RGL_RS_INTERLEAVES-1:0]      syndrome1,
    input wire                                 valid_r3,
    input wire                                 bad_r3,
    input wire                                 fixed_r3,
    input wire  [63:0]                         crc_diff,
    input wire                                 reserved_count,
    input wire                                 good,
    input wire                                 ev_corrected,
    input wire                                 ev_bad
);

  localparam SYMBOLS0 = (`RGL_FLIT_BYTES + `RGL_RS_INTERLEAVES - 1) / `RGL_RS_INTERLEAVES;
  localparam SYMBOLS1 = (`RGL_FLIT_BYTES + `RGL_RS_INTERLEAVES - 2) / `RGL_RS_INTERLEAVES;

  // REGION OF EACH LOCATE BIT
  logic [LOCATE_BITS-1:0] in_lp;
  logic [LOCATE_BITS-1:0] in_crc;
  logic [LOCATE_BITS-1:0] in_parity;

  genvar j;
  genvar s;
  generate
    for (j = 0; j < `RGL_RS_INTERLEAVES; j = j + 1) begin : g_interleave
      localparam SYMBOLS = j == 0 ? SYMBOLS0 : SYMBOLS1;
      localparam BASE = j == 0 ? 0 : SYMBOLS0 + (j - 1) * SYMBOLS1;
      for (s = 0; s < SYMBOLS; s = s + 1) begin : g_symbol
        localparam POS = j + `RGL_RS_INTERLEAVES * s;
        assign in_lp[BASE+s] = POS >= `RGL_LP_BYTE && POS < `RGL_CRC_BYTE;
        assign in_crc[BASE+s] = POS >= `RGL_CRC_BYTE && POS < `RGL_FEC_BYTE;
        assign in_parity[BASE+s] = POS >= `RGL_FEC_BYTE;
      end
    end
  endgenerate

  // OUTCOME TWO CYCLES AFTER THE DECODE
  wire [1:0] fixed_count = 2'(interleave_fixed[0]) + 2'(interleave_fixed[1]) +
      2'(interleave_fixed[2]);
  wire uncorrectable_s0 = |(syndrome0 & ~interleave_fixed);
  wire uncorrectable_s1 = |(~syndrome0 & syndrome1);

  // CORRECTED BYTES, the flit then passing the CRC
  c_corrected_none :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r2 && fixed_count == 2'd0 ##2 good);
  c_corrected_1 :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r2 && fixed_count == 2'd1 ##2 good);
  c_corrected_2 :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r2 && fixed_count == 2'd2 ##2 good);
  c_corrected_3 :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r2 && fixed_count == 2'd3 ##2 good);

  // CORRECTION PLACE
  c_fixed_link_payload :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r2 && |(located & in_lp) ##2 good);
  c_fixed_crc_bytes :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r2 && |(located & in_crc) ##2 good);
  c_fixed_parity_bytes :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r2 && |(located & in_parity) ##2 good);

  // BAD FLITS
  c_bad_flit : cover property (@(posedge clk) disable iff (!rst_n) ev_bad);
  c_uncorrectable_s0_unlocated :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r2 && uncorrectable_s0);
  c_uncorrectable_s1_alone :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r2 && uncorrectable_s1);
  c_crc_fail_after_correction :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r3 && !bad_r3 && fixed_r3 && |crc_diff);
  c_crc_fail_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r3 && !bad_r3 && !fixed_r3 && |crc_diff);
  c_reserved_count :
  cover property (@(posedge clk) disable iff (!rst_n) valid_r3 && !bad_r3 && !(|crc_diff) &&
      reserved_count);
  c_corrected_event : cover property (@(posedge clk) disable iff (!rst_n) ev_corrected);

endmodule

bind rgl_rx_flit_fec rgl_cover_rx_fec #(
    .LOCATE_BITS(LOCATE_BITS)
) u_cover_rx_fec (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid_r2        (valid_r2_reg),
    .interleave_fixed(interleave_fixed),
    .located         (located_reg),
    .syndrome0       (syndrome0_reg),
    .syndrome1       (syndrome1_reg),
    .valid_r3        (valid_r3_reg),
    .bad_r3          (bad_r3_reg),
    .fixed_r3        (fixed_r3_reg),
    .crc_diff        (crc_diff_reg),
    .reserved_count  (reserved_count),
    .good            (good),
    .ev_corrected    (ev_corrected),
    .ev_bad          (ev_bad)
);

`default_nettype wire
