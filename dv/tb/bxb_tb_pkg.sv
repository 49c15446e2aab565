// ============================================================================
// bxb_tb_pkg.sv : top-level testbench classes
// ============================================================================

/* verilator lint_off UNUSEDSIGNAL */  // class members are set by $fscanf and read through handles
/* verilator lint_off UNDRIVEN */  // interface signals are driven from the host class
/* verilator lint_off VARHIDDEN */  // constructor arguments carry the names of the members they set
/* verilator lint_off DECLFILENAME */  // a class file holds a few small related classes

package bxb_tb_pkg;

  // Cover points of the test plan, set by the tests and the scoreboard and
  // counted by cover properties in tb_top
  typedef enum int {
    COV_EARLY_STOP,
    COV_LIMIT_FAIL,
    COV_CRC_CHECK,
    COV_CRC_FAIL,
    COV_SHORT_MSG,
    COV_FIELD_GF16,
    COV_FIELD_GF64,
    COV_FIELD_GF256,
    COV_ABORT_READS,
    COV_SLVERR_MET,
    COV_RESET_DECODE,
    COV_CT_HELD,
    COV_ENC_GF16,
    COV_ENC_GF64,
    COV_ENC_GF256,
    COV_ENC_WEIGHT3,
    COV_ENC_IN_PLACE,
    COV_ENC_NOT_ENCODABLE,
    COV_ENC_ABORT_READ,
    COV_ENC_INFO_ERR,
    COV_ENC_CW_ERR,
    COV_ENC_BACK_TO_BACK,
    COV_MINMAX_GF16,
    COV_MINMAX_GF64,
    COV_MINMAX_GF256,
    COV_MODE_SWITCH,
    COV_POINTS
  } cover_point_e;

  bit [COV_POINTS-1:0] plan_hit;

  `include "bxb_tb_rng.svh"
  `include "bxb_tb_code.svh"
  `include "bxb_tb_vectors.svh"
  `include "bxb_tb_memory.svh"
  `include "bxb_tb_job.svh"
  `include "bxb_tb_host.svh"
  `include "bxb_tb_scoreboard.svh"
  `include "bxb_tb_enc_watch.svh"
  `include "bxb_tb_env.svh"
  `include "bxb_tb_irq_model.svh"

  // Shared with the memory model and the message monitors
  bxb_tb_memory tb_memory;
  bxb_tb_env tb_env;

  `include "bxb_tb_tests.svh"

endpackage
