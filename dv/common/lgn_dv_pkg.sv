// Testbench models shared by the top-level and unit testbenches
package lgn_dv_pkg;
  import lgn_pkg::*;

  localparam real LgnPi = 3.14159265358979323846;
  localparam real LgnSampleRate = 48.0e6;
  localparam int LgnNumBands = 2;

  `include "lgn_dv_codes.svh"
  `include "lgn_dv_aiding.svh"
  `include "lgn_dv_trajectory.svh"
  `include "lgn_dv_front_end.svh"
  `include "lgn_dv_cond_model.svh"
  `include "lgn_dv_chan_model.svh"
  `include "lgn_dv_scenario.svh"
  `include "lgn_dv_bus.svh"
endpackage
