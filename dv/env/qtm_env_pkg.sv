// Top-level verification environment

package qtm_env_pkg;
  import qtm_pkg::*;

  import "DPI-C" function int unsigned qtm_crc32(
    input byte unsigned bytes[],
    input int len
  );

  // Nodes on the fabric: one at home on each port, and a spare one on port 0 that a test can
  // add for PIO packets only
  localparam int unsigned NumPeers = NumPorts + 1;

  // Mirrors of the testbench clock, reset and halt, written by the top
  longint cycle = 0;
  longint reset_release = 0;
  bit rst_n = 0;
  bit halt = 0;
  longint halt_cycle = -1;

  `include "qtm_cfg.svh"
  `include "qtm_packet.svh"
  `include "qtm_pio_op.svh"
  `include "qtm_coverage.svh"
  `include "qtm_slice_agent.svh"
  `include "qtm_mem_agent.svh"
  `include "qtm_read_sb.svh"
  `include "qtm_stream_agent.svh"
  `include "qtm_ref_model.svh"
  `include "qtm_scoreboard.svh"
  `include "qtm_peer.svh"
  `include "qtm_apb_agent.svh"
  `include "qtm_env.svh"
endpackage
