// Pick reference for the unit testbench
package npt_pick_pkg;
  `include "nk_pick_ref.svh"
endpackage
