// Top-level testbench classes

package txd_tb_pkg;

  import txd_pkg::*;
  import txd_regs_pkg::*;
  import txd_ref_pkg::*;

  longint unsigned tb_cycle;
  int unsigned tb_errors;
  string tb_first_error = "";

  // Count an error; the first few are printed
  function automatic void tb_error(string message);
    if (tb_errors == 0) tb_first_error = message;
    tb_errors++;
    if (tb_errors <= 30) $display("ERROR [%0d] %s", tb_cycle, message);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", tb_cycle, message);
  endfunction

  `include "txd_seg.svh"
  `include "txd_axi_dram.svh"
  `include "txd_axi_host.svh"
  `include "txd_axil_driver.svh"
  `include "txd_axis_driver.svh"
  `include "txd_out_monitor.svh"
  `include "txd_scoreboard.svh"
  `include "txd_lookaside_agent.svh"
  `include "txd_case.svh"
  `include "txd_env.svh"
  `include "txd_test_review.svh"
  `include "txd_test_plan.svh"
  `include "txd_traffic.svh"
  `include "txd_test_perf.svh"
  `include "txd_page_count.svh"
  `include "txd_test_pages.svh"
  `include "txd_test_ring.svh"
  `include "txd_test_counters.svh"
  `include "txd_test_regs.svh"
  `include "txd_test_parity.svh"
  `include "txd_test_retire.svh"
  `include "txd_test_defects.svh"
  `include "txd_test.svh"

endpackage
