// ============================================================================
// cas_tb_tests_arb.svh : DTCM wait and DMA share by an independent monitor
// ============================================================================
class cas_arb_tests extends cas_loop_tests;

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
