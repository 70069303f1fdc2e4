// Top-level testbench classes

package szp_tb_pkg;
  import szp_pkg::*;
  import szp_model_pkg::*;

  `include "szp_tb_log.svh"
  `include "szp_tb_packet.svh"
  `include "szp_tb_stream_driver.svh"
  `include "szp_tb_command_monitor.svh"
  `include "szp_tb_stream_monitor.svh"
  `include "szp_tb_axil_driver.svh"
  `include "szp_tb_scoreboard.svh"
  `include "szp_tb_client.svh"
  `include "szp_tb_venue.svh"
  `include "szp_tb_env.svh"
endpackage
