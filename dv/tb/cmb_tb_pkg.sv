// Testbench classes of the Cumbrae-DDRC top
package cmb_tb_pkg;
  import cmb_pkg::*;

  // Controller cycle of the current clock edge, kept by the top
  longint tb_now = 0;

  // Seed of the run, set before any object is built
  int unsigned tb_seed = 1;

  // Byte addresses of the build's AXI address width, set with the seed
  longint unsigned tb_addr_mask = 64'hF_FFFF_FFFF;

  `include "cmb_tb_rng.svh"
  `include "cmb_tb_cfg.svh"
  `include "cmb_axi_burst.svh"
  `include "cmb_ref_model.svh"
  `include "cmb_scoreboard.svh"
  `include "cmb_axi_master.svh"
  `include "cmb_apb_driver.svh"
  `include "cmb_tb_ecc.svh"
endpackage
