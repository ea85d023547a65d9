// SA tests of tb_top

if (1) begin : sa_area
  // The processes of the area state call the methods of the class below.
  typedef class sa_tests;

  `include "sa/sa_state.svh"
  `include "sa/sa_bound_state.svh"
  `include "sa/sa_pair_state.svh"

  class sa_tests;
    `include "sa/sa_lib.svh"
    `include "sa/sa_directed_tests.svh"
    `include "sa/sa_traffic_tests.svh"
    `include "sa/sa_case_tests.svh"
    `include "sa/sa_family_tests.svh"
    `include "sa/sa_bound_tests.svh"
    `include "sa/sa_queue_tests.svh"
    `include "sa/sa_pair_tests.svh"

    // The selector and SA scoreboards and the model's SA side follow every SA test from
    // time 0.
    static function automatic void start_sa_test();
      model_users++;
      trace_commands = $test$plusargs("trace");
      sa_driver.set_seed(seed * 13 + 5);
      crypto.set_seed(seed * 17 + 6);
      ref_sa_built = 1'b1;
      sa_model_on = 1'b1;
      sa_area_active = 1'b1;
    endfunction
  endclass

`define SA_TEST(NAME, CALL) `TB_TOP_TEST(NAME, begin sa_tests::start_sa_test(); CALL; end)

  `SA_TEST("sa_commands", sa_tests::test_commands())
  `SA_TEST("sa_verdicts", sa_tests::test_verdicts())
  `SA_TEST("sa_outbound", sa_tests::test_outbound())
  `SA_TEST("sa_modify_limits", sa_tests::test_modify_limits())
  `SA_TEST("sa_esn_wrap", sa_tests::test_esn_wrap())
  `SA_TEST("sa_events", sa_tests::test_events())
  `SA_TEST("sa_alloc_full_rate", sa_tests::test_alloc_full_rate())
  `SA_TEST("model_forward_gap", sa_tests::test_forward_gap())
  `SA_TEST("sa_reorder", sa_tests::test_reorder())
  `SA_TEST("sa_rekey", sa_tests::test_rekey())
  `SA_TEST("sa_reset_traffic", sa_tests::test_reset_traffic())
  `SA_TEST("sa_first_cycle", sa_tests::test_first_cycle())
  `SA_TEST("model_reset_stale_commit", sa_tests::test_reset_stale_commit())
  `SA_TEST("model_dropped_expiry", sa_tests::test_dropped_expiry())
  `SA_TEST("sa_pipe_ob", sa_tests::test_pipe_ob())
  `SA_TEST("sa_pipe_ib", sa_tests::test_pipe_ib())
  `SA_TEST("sa_pipe_life", sa_tests::test_pipe_life())
  `SA_TEST("sa_random", sa_tests::test_random())
  `SA_TEST("sa_throughput", sa_tests::test_throughput())
  `SA_TEST("sa_dual_stack", sa_tests::test_dual_stack())
  `SA_TEST("sa_keys", sa_tests::test_keys())
  `SA_TEST("sa_event_bound", sa_tests::test_event_bound())
  `SA_TEST("sa_event_queueing", sa_tests::test_event_queueing())
  `SA_TEST("sa_event_dropped", sa_tests::test_event_dropped())
  `SA_TEST("sa_inbound_stall", sa_tests::test_inbound_stall())
  `SA_TEST("sa_result_stall", sa_tests::test_result_stall())
  `SA_TEST("sa_commit_stall", sa_tests::test_commit_stall())
  `SA_TEST("sa_protect_latency", sa_tests::test_protect_latency())
  `SA_TEST("sa_limit_consecutive", sa_tests::test_limit_consecutive())
  `SA_TEST("sa_last_row", sa_tests::test_last_row())
  `SA_TEST("sa_pair_distance", sa_tests::test_pair_distance())
  `SA_TEST("sa_check_after_commit", sa_tests::test_check_after_commit())

`undef SA_TEST
end
