// ============================================================================
// bxb_tb_pkg.sv : top-level testbench classes
// ============================================================================

/* verilator lint_off UNUSEDSIGNAL */  // class members are set by $fscanf and read through handles
/* verilator lint_off UNDRIVEN */  // interface signals are driven from the host class
/* verilator lint_off VARHIDDEN */  // constructor arguments carry the names of the members they set
/* verilator lint_off DECLFILENAME */  // a class file holds a few small related classes

package bxb_tb_pkg;

  `include "bxb_tb_rng.svh"
  `include "bxb_tb_code.svh"
  `include "bxb_tb_vectors.svh"
  `include "bxb_tb_memory.svh"
  `include "bxb_tb_job.svh"
  `include "bxb_tb_host.svh"
  `include "bxb_tb_scoreboard.svh"
  `include "bxb_tb_env.svh"
  `include "bxb_tb_irq_model.svh"

  // Shared with the memory model and the message monitors
  bxb_tb_memory tb_memory;
  bxb_tb_env tb_env;

  `include "bxb_tb_tests.svh"

endpackage
