// Bank testbench classes

package pb_bank_tb_pkg;
  // Cycle counts are longint and most counters int, so mixed arithmetic widens on purpose
  /* verilator lint_off WIDTHEXPAND */
  `include "pb_tb_util.svh"
  `include "pb_tb_ref.svh"
  `include "pb_tb_core.svh"
  `include "pb_tb_fabric.svh"
  `include "pb_tb_walker.svh"
  `include "pb_tb_env.svh"
  `include "pb_tb_backdoor.svh"
  `include "pb_tb_tests.svh"
  /* verilator lint_on WIDTHEXPAND */
endpackage
