// ============================================================================
// bxb_tb_tests.svh : top-level tests selected by +test=NAME
// ============================================================================

`include "test_ref_ebn0.svh"
`include "test_fields.svh"
`include "test_throughput.svh"
`include "test_bus_errors.svh"
`include "test_reset.svh"
`include "test_dr1_early_stop.svh"
`include "test_dr3_short.svh"
`include "test_abort.svh"
`include "test_code_swap.svh"
`include "test_harq_chain.svh"
`include "test_abort_wrap.svh"
`include "test_abort_late.svh"
`include "test_abort_queued.svh"
`include "test_short_column.svh"
`include "test_load_rate.svh"
`include "test_random.svh"
`include "test_irq.svh"
`include "test_priority.svh"
`include "test_encode.svh"
`include "test_enc_rate.svh"
`include "test_regs.svh"
`include "test_minmax.svh"
`include "test_mode_switch.svh"
`include "test_abort_enc.svh"
`include "test_abort_bus_error.svh"
`include "test_sym_out.svh"
`include "test_sym_fields.svh"
`include "test_sym_abort.svh"
`include "test_sym_mix.svh"

function automatic bxb_tb_test make_test(string name, bxb_tb_env env);
  case (name)
    "ref_ebn0": begin
      test_ref_ebn0 t = new(env);
      return t;
    end
    "fields": begin
      test_fields t = new(env);
      return t;
    end
    "throughput": begin
      test_throughput t = new(env);
      return t;
    end
    "bus_errors": begin
      test_bus_errors t = new(env);
      return t;
    end
    "reset": begin
      test_reset t = new(env);
      return t;
    end
    "dr1_early_stop": begin
      test_dr1_early_stop t = new(env);
      return t;
    end
    "dr3_short": begin
      test_dr3_short t = new(env);
      return t;
    end
    "abort": begin
      test_abort t = new(env);
      return t;
    end
    "code_swap": begin
      test_code_swap t = new(env);
      return t;
    end
    "harq_chain": begin
      test_harq_chain t = new(env);
      return t;
    end
    "abort_wrap": begin
      test_abort_wrap t = new(env);
      return t;
    end
    "abort_late": begin
      test_abort_late t = new(env);
      return t;
    end
    "abort_queued": begin
      test_abort_queued t = new(env);
      return t;
    end
    "short_column": begin
      test_short_column t = new(env);
      return t;
    end
    "load_rate": begin
      test_load_rate t = new(env);
      return t;
    end
    "random": begin
      test_random t = new(env);
      return t;
    end
    "irq": begin
      test_irq t = new(env);
      return t;
    end
    "priority": begin
      test_priority t = new(env);
      return t;
    end
    "encode": begin
      test_encode t = new(env);
      return t;
    end
    "enc_rate": begin
      test_enc_rate t = new(env);
      return t;
    end
    "regs": begin
      test_regs t = new(env);
      return t;
    end
    "minmax": begin
      test_minmax t = new(env);
      return t;
    end
    "mode_switch": begin
      test_mode_switch t = new(env);
      return t;
    end
    "abort_enc": begin
      test_abort_enc t = new(env);
      return t;
    end
    "abort_bus_error": begin
      test_abort_bus_error t = new(env);
      return t;
    end
    "sym_out": begin
      test_sym_out t = new(env);
      return t;
    end
    "sym_small": begin
      test_sym_small t = new(env);
      return t;
    end
    "sym_fields": begin
      test_sym_fields t = new(env);
      return t;
    end
    "sym_abort": begin
      test_sym_abort t = new(env);
      return t;
    end
    "sym_mix": begin
      test_sym_mix t = new(env);
      return t;
    end
    "sym_throughput": begin
      test_sym_throughput t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
