// Control-path tests of tb_top

if (1) begin : ctrl_area
  `include "ctrl/ctrl_state.svh"
  `include "ctrl/ctrl_init_state.svh"

  class ctrl_tests;
    `include "ctrl/ctrl_lib.svh"
    `include "ctrl/ctrl_register_tests.svh"
    `include "ctrl/ctrl_queue_tests.svh"
    `include "ctrl/ctrl_command_tests.svh"
    `include "ctrl/ctrl_reset_tests.svh"
    `include "ctrl/ctrl_random_test.svh"
    `include "ctrl/ctrl_init_tests.svh"
  endclass

  `TB_TOP_TEST("reg_reset", ctrl_tests::test_reg_reset())
  `TB_TOP_TEST("reg_access", ctrl_tests::test_reg_access())
  `TB_TOP_TEST("reg_strobe", ctrl_tests::test_reg_strobe())
  `TB_TOP_TEST("reg_unmapped", ctrl_tests::test_reg_unmapped())
  `TB_TOP_TEST("id_config", ctrl_tests::test_id_config())
  `TB_TOP_TEST("nop_order", ctrl_tests::test_nop_order())
  `TB_TOP_TEST("cmdq_overflow", ctrl_tests::test_cmdq_overflow())
  `TB_TOP_TEST("evq_order", ctrl_tests::test_evq_order())
  `TB_TOP_TEST("evq_full", ctrl_tests::test_evq_full())
  `TB_TOP_TEST("evq_empty", ctrl_tests::test_evq_empty())
  `TB_TOP_TEST("evq_pop_empty", ctrl_tests::test_evq_pop_empty())
  `TB_TOP_TEST("evq_event_stream", ctrl_tests::test_evq_event_stream())
  `TB_TOP_TEST("irq", ctrl_tests::test_irq())
  `TB_TOP_TEST("bad_opcode", ctrl_tests::test_bad_opcode())
  `TB_TOP_TEST("not_built", ctrl_tests::test_not_built())
  `TB_TOP_TEST("check_policy_add", ctrl_tests::test_check_policy_add())
  `TB_TOP_TEST("check_policy_modify", ctrl_tests::test_check_policy_modify())
  `TB_TOP_TEST("check_tuple_set", ctrl_tests::test_check_tuple_set())
  `TB_TOP_TEST("check_slot_clear", ctrl_tests::test_check_slot_clear())
  `TB_TOP_TEST("batch_failed", ctrl_tests::test_batch_failed())
  `TB_TOP_TEST("reset_traffic", ctrl_tests::test_reset_traffic())
  `TB_TOP_TEST("axi_first_cycle", ctrl_tests::test_axi_first_cycle())
  `TB_TOP_TEST("init_commands", ctrl_tests::test_init_commands())
  `TB_TOP_TEST("push_capture", ctrl_tests::test_push_capture())
  `TB_TOP_TEST("ready_init", ctrl_tests::test_ready_init())
  `TB_TOP_TEST("random", ctrl_tests::test_random())
  `TB_TOP_TEST("init_ready_cycle", ctrl_tests::test_init_ready_cycle())
  `TB_TOP_TEST("init_reset_traffic", ctrl_tests::test_init_reset_traffic())
end
