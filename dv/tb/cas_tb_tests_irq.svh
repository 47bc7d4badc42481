// ============================================================================
// cas_tb_tests_irq.svh : Interrupt controller scenarios
// ============================================================================
class cas_irq_tests extends cas_dma_tests;

  function new(cas_env env, int seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task automatic run_test(string name, output bit known);
    known = 1;
    case (name)
      default: super.run_test(name, known);
    endcase
  endtask
endclass
