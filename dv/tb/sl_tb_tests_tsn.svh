// =============================================================================
// sl_tb_tests_tsn.svh: tests of the stop path, watchdog, preemption and sequences
// =============================================================================

function automatic sl_tb_test sl_tb_make_test(string name, sl_tb_env env);
  sl_tb_test test = sl_tb_make_base_test(name, env);
  return test;
endfunction
