package gdk_tb_pkg;
  import gdk_i2c_bfm_pkg::*;

  `include "gdk_tb_cover.svh"
  `include "gdk_tb_format.svh"
  `include "gdk_tb_ae.svh"
  `include "gdk_tb_ecc.svh"
  `include "gdk_tb_config.svh"
  `include "gdk_tb_packet.svh"
  `include "gdk_tb_crossing.svh"
  `include "gdk_tb_stimulus.svh"
  `include "gdk_tb_collector.svh"
  `include "gdk_tb_model.svh"
  `include "gdk_tb_allocator.svh"
  `include "gdk_tb_scoreboard.svh"
  `include "gdk_tb_registers.svh"
  `include "gdk_tb_env.svh"
  typedef class gdk_tb_mode_tests;
  typedef class gdk_tb_release_tests;
  typedef class gdk_tb_ecc_tests;
  typedef class gdk_tb_flag_tests;
  typedef class gdk_tb_ae_tests;
  typedef class gdk_tb_ae_extreme_tests;
  typedef class gdk_tb_ae_writes_tests;
  typedef class gdk_tb_ae_traffic_tests;
  `include "gdk_tb_tests.svh"
  `include "gdk_tb_tests_modes.svh"
  `include "gdk_tb_tests_release.svh"
  `include "gdk_tb_tests_ecc.svh"
  `include "gdk_tb_tests_flag.svh"
  `include "gdk_tb_tests_ae.svh"
  `include "gdk_tb_tests_ae_extremes.svh"
  `include "gdk_tb_tests_ae_writes.svh"
  `include "gdk_tb_tests_ae_traffic.svh"

endpackage
