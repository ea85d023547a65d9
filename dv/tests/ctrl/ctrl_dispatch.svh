// Control-path tests of tb_top

if (1) begin : ctrl_area
  `include "ctrl/ctrl_lib.svh"
  `include "ctrl/ctrl_register_tests.svh"
  `include "ctrl/ctrl_queue_tests.svh"
  `include "ctrl/ctrl_command_tests.svh"
  `include "ctrl/ctrl_reset_tests.svh"
  `include "ctrl/ctrl_random_test.svh"

  `TB_TOP_TEST("reg_reset", test_reg_reset())
  `TB_TOP_TEST("reg_access", test_reg_access())
  `TB_TOP_TEST("reg_strobe", test_reg_strobe())
  `TB_TOP_TEST("reg_unmapped", test_reg_unmapped())
  `TB_TOP_TEST("id_config", test_id_config())
  `TB_TOP_TEST("nop_order", test_nop_order())
  `TB_TOP_TEST("cmdq_overflow", test_cmdq_overflow())
  `TB_TOP_TEST("evq_order", test_evq_order())
  `TB_TOP_TEST("evq_full", test_evq_full())
  `TB_TOP_TEST("evq_empty", test_evq_empty())
  `TB_TOP_TEST("evq_pop_empty", test_evq_pop_empty())
  `TB_TOP_TEST("irq", test_irq())
  `TB_TOP_TEST("bad_opcode", test_bad_opcode())
  `TB_TOP_TEST("not_built", test_not_built())
  `TB_TOP_TEST("check_policy_add", test_check_policy_add())
  `TB_TOP_TEST("check_policy_modify", test_check_policy_modify())
  `TB_TOP_TEST("check_tuple_set", test_check_tuple_set())
  `TB_TOP_TEST("check_slot_clear", test_check_slot_clear())
  `TB_TOP_TEST("batch_failed", test_batch_failed())
  `TB_TOP_TEST("reset_traffic", test_reset_traffic())
  `TB_TOP_TEST("axi_first_cycle", test_axi_first_cycle())
  `TB_TOP_TEST("init_commands", test_init_commands())
  `TB_TOP_TEST("push_capture", test_push_capture())
  `TB_TOP_TEST("ready_init", test_ready_init())
  `TB_TOP_TEST("random", test_random())
end
