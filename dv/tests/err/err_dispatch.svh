// Error injection tests of tb_top

if (1) begin : err_area
  `include "err/err_state.svh"
  `include "err/err_queue_state.svh"
  `include "err/err_seq_state.svh"
  `include "err/err_merge_state.svh"
  `include "err/err_stash_state.svh"
  `include "err/err_edge_state.svh"

  class err_tests;
    `include "err/err_lib.svh"
    `include "err/err_tests.svh"
    `include "err/err_move_tests.svh"
    `include "err/err_load_tests.svh"
    `include "err/err_sa_tests.svh"
    `include "err/err_table_lib.svh"
    `include "err/err_table_tests.svh"
    `include "err/err_repair_tests.svh"
    `include "err/err_repair_edge_tests.svh"
    `include "err/err_report_tests.svh"
    `include "err/err_merge_tests.svh"
    `include "err/err_queue_tests.svh"
    `include "err/err_seq_tests.svh"
    `include "err/err_stash_tests.svh"
    `include "err/err_edge_tests.svh"

    // The model scoreboard follows every error test from time 0.
    static function automatic void start_error_test();
      model_users++;
      trace_commands = $test$plusargs("trace");
      check_model_hash();
    endfunction
  endclass

`define ERR_TEST(NAME, CALL) `TB_TOP_TEST(NAME, begin err_tests::start_error_test(); CALL; end)

  `ERR_TEST("err_single_bank", err_tests::test_single_bank())
  `ERR_TEST("err_single_other", err_tests::test_single_other())
  `ERR_TEST("err_double_bank", err_tests::test_double_bank())
  `ERR_TEST("err_delete_modify", err_tests::test_delete_modify())
  `ERR_TEST("err_double_stash", err_tests::test_double_stash())
  `ERR_TEST("err_double_action", err_tests::test_double_action())
  `ERR_TEST("err_slot_clear", err_tests::test_slot_clear())
  `ERR_TEST("err_move", err_tests::test_move())
  `ERR_TEST("err_load", err_tests::test_load())
  `TB_TOP_TEST("err_sa_hash", err_tests::test_sa_hash())
  `TB_TOP_TEST("err_sa_state", err_tests::test_sa_state())
  `ERR_TEST("err_table_action", err_tests::test_table(TABLE_ACTION))
  `ERR_TEST("err_table_counter", err_tests::test_table(TABLE_COUNTER))
  `ERR_TEST("err_table_descriptor", err_tests::test_table(TABLE_DESCRIPTOR))
  `ERR_TEST("err_table_sad", err_tests::test_table(TABLE_SAD))
  `ERR_TEST("err_table_master", err_tests::test_table(TABLE_SA_MASTER))
  `ERR_TEST("err_table_replica", err_tests::test_table(TABLE_SA_REPLICA))
  `ERR_TEST("err_table_limits", err_tests::test_table(TABLE_SA_LIMIT))
  `ERR_TEST("err_hot_slot", err_tests::test_hot_slot())
  `ERR_TEST("err_counter_hot", err_tests::test_counter_hot())
  `ERR_TEST("err_scrub_race", err_tests::test_scrub_race())
  `ERR_TEST("err_scrub_measure", err_tests::test_scrub_measure())
  `ERR_TEST("err_repair_codes", err_tests::test_repair_codes())
  `ERR_TEST("err_repair_counter", err_tests::test_repair_counter())
  `ERR_TEST("err_repair_modify", err_tests::test_repair_modify())
  `ERR_TEST("err_repair_delete", err_tests::test_repair_delete())
  `ERR_TEST("err_repair_clear", err_tests::test_repair_clear())
  `ERR_TEST("err_repair_big_batch", err_tests::test_repair_big_batch())
  `ERR_TEST("err_repair_free_id", err_tests::test_repair_free_id())
  `ERR_TEST("err_repair_cleared_delete", err_tests::test_repair_cleared_delete())
  `ERR_TEST("err_repair_cleared_modify", err_tests::test_repair_cleared_modify())
  `ERR_TEST("err_repair_abort", err_tests::test_repair_abort())
  `TB_TOP_TEST("err_event_merge", err_tests::test_event_merge())
  `TB_TOP_TEST("err_report_burst", err_tests::test_report_burst())
  `TB_TOP_TEST("err_merge_meet", err_tests::test_merge_meet())
  `TB_TOP_TEST("err_merge_full", err_tests::test_merge_full())
  `TB_TOP_TEST("err_merge_clear", err_tests::test_merge_clear())
  `TB_TOP_TEST("err_merge_raise", err_tests::test_merge_raise())
  `TB_TOP_TEST("err_merge_owed", err_tests::test_merge_owed())
  `TB_TOP_TEST("err_queue_ecc", err_tests::test_queue_ecc())
  `ERR_TEST("err_seq_end", err_tests::test_seq_end())
  `TB_TOP_TEST("err_repair_lost_row", err_tests::test_repair_lost_row())
  `ERR_TEST("err_first_report", err_tests::test_first_report())
  `ERR_TEST("err_scrub_repair", err_tests::test_scrub_repair())
  `ERR_TEST("err_move_lookups", err_tests::test_move_lookups())
  `TB_TOP_TEST("err_limit_full_merge", err_tests::test_limit_full_merge())
  `TB_TOP_TEST("err_master_window", err_tests::test_master_window())

`undef ERR_TEST
end
