// Error injection tests of tb_top

if (1) begin : err_area
  bit trace_commands = 1'b0;

  `include "err/err_lib.svh"
  `include "err/err_tests.svh"
  `include "err/err_move_tests.svh"
  `include "err/err_load_tests.svh"
  `include "err/err_sa_tests.svh"
  `include "err/err_table_lib.svh"
  `include "err/err_table_tests.svh"

  // The model scoreboard follows every error test from time 0.
  function automatic void start_error_test();
    model_users++;
    trace_commands = $test$plusargs("trace");
    check_model_hash();
  endfunction

`define ERR_TEST(NAME, CALL) `TB_TOP_TEST(NAME, begin start_error_test(); CALL; end)

  `ERR_TEST("err_single_bank", test_single_bank())
  `ERR_TEST("err_single_other", test_single_other())
  `ERR_TEST("err_double_bank", test_double_bank())
  `ERR_TEST("err_delete_modify", test_delete_modify())
  `ERR_TEST("err_double_stash", test_double_stash())
  `ERR_TEST("err_double_action", test_double_action())
  `ERR_TEST("err_slot_clear", test_slot_clear())
  `ERR_TEST("err_move", test_move())
  `ERR_TEST("err_load", test_load())
  `TB_TOP_TEST("err_sa_hash", test_sa_hash())
  `TB_TOP_TEST("err_sa_state", test_sa_state())
  `ERR_TEST("err_table_action", test_table(TABLE_ACTION))
  `ERR_TEST("err_table_counter", test_table(TABLE_COUNTER))
  `ERR_TEST("err_table_descriptor", test_table(TABLE_DESCRIPTOR))
  `ERR_TEST("err_table_sad", test_table(TABLE_SAD))
  `ERR_TEST("err_table_master", test_table(TABLE_SA_MASTER))
  `ERR_TEST("err_table_replica", test_table(TABLE_SA_REPLICA))
  `ERR_TEST("err_table_limits", test_table(TABLE_SA_LIMIT))
  `ERR_TEST("err_hot_slot", test_hot_slot())
  `ERR_TEST("err_counter_hot", test_counter_hot())
  `ERR_TEST("err_scrub_race", test_scrub_race())
  `ERR_TEST("err_scrub_measure", test_scrub_measure())

`undef ERR_TEST
end
