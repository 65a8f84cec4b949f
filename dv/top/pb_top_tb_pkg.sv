// Classes of the top-level testbench

package pb_top_tb_pkg;
  import pb_pkg::*;

  `include "pb_top_util.svh"
  `include "pb_top_cfg.svh"
  `include "pb_top_ref.svh"
  `include "pb_top_core.svh"
  `include "pb_top_fabric.svh"
  `include "pb_top_stream_ref.svh"
  `include "pb_top_apb.svh"
  `include "pb_top_trace.svh"
  `include "pb_top_bank_stats.svh"

  // Shared by the bank monitors and the tests
  pb_top_bank_stats bank_stats_handle;

  function automatic pb_top_bank_stats bank_stats();
    if (bank_stats_handle == null) bank_stats_handle = new();
    return bank_stats_handle;
  endfunction

  `include "pb_top_env.svh"
  `include "pb_top_tests.svh"
endpackage
