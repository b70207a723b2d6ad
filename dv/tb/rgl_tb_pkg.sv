// Testbench classes of the link-layer top-level test.

`include "rgl_defs.vh"

package rgl_tb_pkg;
  `include "rgl_tb_types.svh"
  `include "rgl_report.svh"
  `include "rgl_seg_parser.svh"
  `include "rgl_channel.svh"
  `include "rgl_phy.svh"
  `include "rgl_source.svh"
  `include "rgl_sink.svh"
  `include "rgl_apb_master.svh"
  `include "rgl_ref_model.svh"
  `include "rgl_env.svh"
  `include "rgl_rx_watch.svh"
  `include "rgl_reg_model.svh"
  `include "rgl_tests.svh"
endpackage
