// SA tests of tb_top

if (1) begin : sa_area
  `include "sa/sa_lib.svh"
  `include "sa/sa_directed_tests.svh"
  `include "sa/sa_traffic_tests.svh"
  `include "sa/sa_case_tests.svh"
  `include "sa/sa_family_tests.svh"

  // The SA scoreboard and the model's SA side follow every SA test from time 0.
  function automatic void start_sa_test();
    trace_commands = $test$plusargs("trace");
    sa_driver.set_seed(seed * 13 + 5);
    crypto.set_seed(seed * 17 + 6);
    ref_sa_built = 1'b1;
    sa_model_on = 1'b1;
    sa_area_active = 1'b1;
  endfunction

`define SA_TEST(NAME, CALL) `TB_TOP_TEST(NAME, begin start_sa_test(); CALL; end)

  `SA_TEST("sa_commands", test_commands())
  `SA_TEST("sa_verdicts", test_verdicts())
  `SA_TEST("sa_outbound", test_outbound())
  `SA_TEST("sa_modify_limits", test_modify_limits())
  `SA_TEST("sa_esn_wrap", test_esn_wrap())
  `SA_TEST("sa_events", test_events())
  `SA_TEST("sa_alloc_full_rate", test_alloc_full_rate())
  `SA_TEST("model_forward_gap", test_forward_gap())
  `SA_TEST("sa_reorder", test_reorder())
  `SA_TEST("sa_rekey", test_rekey())
  `SA_TEST("sa_reset_traffic", test_reset_traffic())
  `SA_TEST("sa_first_cycle", test_first_cycle())
  `SA_TEST("model_reset_stale_commit", test_reset_stale_commit())
  `SA_TEST("model_dropped_expiry", test_dropped_expiry())
  `SA_TEST("sa_pipe_ob", test_pipe_ob())
  `SA_TEST("sa_pipe_ib", test_pipe_ib())
  `SA_TEST("sa_pipe_life", test_pipe_life())
  `SA_TEST("sa_random", test_random())
  `SA_TEST("sa_throughput", test_throughput())
  `SA_TEST("sa_dual_stack", test_dual_stack())
  `SA_TEST("sa_keys", test_keys())

`undef SA_TEST
end
