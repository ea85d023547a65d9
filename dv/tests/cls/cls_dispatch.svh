// Classifier tests of tb_top

if (1) begin : cls_area
  `include "cls/cls_state.svh"
  `include "cls/cls_stash_state.svh"

  class cls_tests;
    `include "cls/cls_lib.svh"
    `include "cls/cls_directed_tests.svh"
    `include "cls/cls_load_tests.svh"
    `include "cls/cls_latency_tests.svh"
    `include "cls/cls_case_tests.svh"
    `include "cls/cls_renumber_tests.svh"
    `include "cls/cls_family_tests.svh"
    `include "cls/cls_v6_tests.svh"
    `include "cls/cls_stash_tests.svh"

    // The model scoreboard follows every classifier test from time 0.
    static function automatic void start_classifier_test();
      model_users++;
      trace_commands = $test$plusargs("trace");
      void'($value$plusargs("command_timeout=%d", command_timeout));
    endfunction
  endclass

  // servers
  initial begin : bus_server
    cls_tests::bus_serve();
  end

  initial begin : reset_server
    cls_tests::reset_serve();
  end

  initial begin : lookup_server
    cls_tests::lookup_serve();
  end

`define CLS_TEST(NAME, CALL) \
  `TB_TOP_TEST(NAME, begin cls_tests::start_classifier_test(); cls_tests::CALL; end)

  `CLS_TEST("cls_port_ranges", test_port_ranges())
  `CLS_TEST("cls_addr_range", test_addr_range())
  `CLS_TEST("cls_cross_product", test_cross_product())
  `CLS_TEST("cls_equal_priority", test_equal_priority())
  `CLS_TEST("cls_apart", test_apart())
  `CLS_TEST("cls_ib_rules", test_ib_rules())
  `CLS_TEST("cls_batch_failed", test_batch_failed())
  `CLS_TEST("cls_empty_commit", test_empty_commit())
  `CLS_TEST("cls_tuple_set", test_tuple_set())
  `CLS_TEST("cls_counters", test_counters())
  `CLS_TEST("cls_random", test_random())
  `CLS_TEST("cls_random_wildcard", test_random_wildcard())
  `CLS_TEST("cls_churn", test_churn())
  `CLS_TEST("cls_reset_traffic", test_reset_traffic())
  `CLS_TEST("cls_throughput", test_throughput())
  `CLS_TEST("cls_latency", test_latency())
  `CLS_TEST("cls_latency_maint", test_latency_maint())
  `CLS_TEST("cls_stall", test_stall())
  `CLS_TEST("cls_result_stall", test_result_stall())
  `CLS_TEST("cls_fill", test_fill("cls_fill", FAMILY_IPV4))
  `CLS_TEST("model_path_revisit", test_path_revisit())
  `CLS_TEST("cls_renumber", test_renumber())
  `CLS_TEST("cls_fill_host", test_fill_family(FamilyHost))
  `CLS_TEST("cls_fill_subnet", test_fill_family(FamilySubnet))
  `CLS_TEST("cls_fill_range", test_fill_family(FamilyRange))
  `CLS_TEST("cls_cross_product_tuples", test_cross_product_tuples())
  `CLS_TEST("cls_tuple_order", test_tuple_order())
  `CLS_TEST("cls_v6_ranges", test_v6_ranges())
  `CLS_TEST("cls_v6_apart", test_v6_apart())
  `CLS_TEST("cls_v6_long_prefix", test_v6_long_prefix())
  `CLS_TEST("cls_fill_v6", test_fill("cls_fill_v6", FAMILY_IPV6))
  `CLS_TEST("cls_stash_priority", test_stash_priority())
  `CLS_TEST("cls_stash_epoch", test_stash_epoch())
  `CLS_TEST("cls_stash_slots", test_stash_slots())
  `CLS_TEST("cls_stash_fields", test_stash_fields())
end
