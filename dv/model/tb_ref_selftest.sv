// Directed self-test of the reference model
module tb_ref_selftest;

  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ref_pkg::*;

  localparam string TestName = "ref_selftest";

  typedef logic [CmdArgWords-1:0][31:0] args_t;

  // outer family IPv6, ARG2 bit 16
  localparam args_t FamilyIpv6 = args_t'(1) << (2 * 32 + 16);
  typedef logic [CplDataWords-1:0][31:0] data_t;

  int unsigned errors = 0;
  int unsigned checks = 0;
  string first_error = "";
  logic [15:0] next_tag = 16'h0100;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (condition) return;
    if (errors == 0) first_error = what;
    errors++;
    $display("ERROR %s: %s", TestName, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [11:0] id;
    action_e     action;
    dir_e        dir;
    logic        proto_any;
    logic [23:0] prio;
    logic [11:0] vrf;
    logic [7:0]  proto;
    logic [21:0] sa;
    logic [15:0] src_port_lo;
    logic [15:0] src_port_hi;
    logic [15:0] dst_port_lo;
    logic [15:0] dst_port_hi;
    logic [31:0] src_lo;
    logic [31:0] src_hi;
    logic [31:0] dst_lo;
    logic [31:0] dst_hi;
  } spec_t;

  function automatic spec_t any_policy(input int unsigned id, input action_e action,
                                       input int unsigned prio);
    spec_t spec = '0;
    spec.id = 12'(id);
    spec.action = action;
    spec.dir = DIR_OUT;
    spec.proto_any = 1'b1;
    spec.prio = 24'(prio);
    spec.sa = 22'h12_3401 + 22'(id);
    spec.src_port_hi = 16'hffff;
    spec.dst_port_hi = 16'hffff;
    spec.src_hi = '1;
    spec.dst_hi = '1;
    return spec;
  endfunction

  function automatic args_t add_args(input spec_t spec);
    args_t args = '0;
    args[0] = {7'h0, spec.proto_any, 2'b0, 1'b0, spec.dir, 2'b0, spec.action, 4'h0, spec.id};
    args[1] = {8'h0, spec.prio};
    args[2] = {8'h0, spec.proto, 4'h0, spec.vrf};
    args[3] = {10'h0, spec.sa};
    args[4] = {spec.src_port_hi, spec.src_port_lo};
    args[5] = {spec.dst_port_hi, spec.dst_port_lo};
    args[SrcLowArg] = spec.src_lo;
    args[SrcHighArg] = spec.src_hi;
    args[DstLowArg] = spec.dst_lo;
    args[DstHighArg] = spec.dst_hi;
    return args;
  endfunction

  function automatic args_t id_args(input int unsigned id, input logic [31:0] upper = 0);
    args_t args = '0;
    args[0] = upper | 32'(id);
    return args;
  endfunction

  function automatic args_t modify_args(
      input int unsigned id, input bit set_action, input action_e action, input bit set_sa,
      input logic [21:0] sa, input bit set_prio, input int unsigned prio);
    args_t args = '0;
    args[0] = {1'b0, set_prio, set_sa, set_action, 10'h0, action, 4'h0, 12'(id)};
    args[1] = 32'(prio);
    args[3] = 32'(sa);
    return args;
  endfunction

  // The hand-written completion goes to the model as the block's answer, so the
  // model must agree with it.
  function automatic void expect_cpl(input string what, input logic [7:0] opcode, input args_t args,
                                     input code_e code, input data_t data = '0);
    cmd_t  cmd;
    cpl_t  seen;
    string message;
    cmd.opcode = opcode_e'(opcode);
    cmd.tag = next_tag++;
    cmd.args = args;
    seen.code = code;
    seen.data = data;
    check(ref_model::ref_complete(cmd, seen, '0, message), {what, ": ", message});
  endfunction

  // a wrong answer must be caught
  function automatic void expect_refused(input string what, input logic [7:0] opcode,
                                         input args_t args, input code_e code,
                                         input data_t data = '0);
    cmd_t  cmd;
    cpl_t  seen;
    string message;
    cmd.opcode = opcode_e'(opcode);
    cmd.tag = next_tag++;
    cmd.args = args;
    seen.code = code;
    seen.data = data;
    check(!ref_model::ref_complete(cmd, seen, '0, message), {what, ": wrong completion accepted"});
  endfunction

  function automatic data_t add_data(input int unsigned gen, input int unsigned entries);
    data_t data = '0;
    data[0] = 32'(gen);
    data[1] = 32'(entries);
    return data;
  endfunction

  function automatic data_t words(input logic [31:0] word0, input logic [31:0] word1 = 0,
                                  input logic [31:0] word2 = 0, input logic [31:0] word3 = 0);
    data_t data;
    data[0] = word0;
    data[1] = word1;
    data[2] = word2;
    data[3] = word3;
    return data;
  endfunction

  function automatic sel_req_t request(input logic [11:0] vrf, input logic [31:0] src,
                                       input logic [31:0] dst, input logic [7:0] proto,
                                       input logic [15:0] src_port, input logic [15:0] dst_port);
    sel_req_t req = '0;
    req.vrf = vrf;
    req.src_addr = src;
    req.dst_addr = dst;
    req.proto = proto;
    req.src_port = src_port;
    req.dst_port = dst_port;
    req.length = 16'd100;
    return req;
  endfunction

  function automatic sel_res_t now(input dir_e dir, input sel_req_t req);
    return ref_model::ref_classify(ref_version, dir, req);
  endfunction

  function automatic void expect_match(input string what, input dir_e dir, input sel_req_t req,
                                       input reason_e reason, input int unsigned id = 0,
                                       input int unsigned gen = 0);
    sel_res_t res = now(dir, req);
    if (reason == REASON_NO_MATCH) begin
      check(
          !res.matched && res.reason == REASON_NO_MATCH && res.action == ACTION_DISCARD &&
                res.policy == 0 && res.sa == 0,
          $sformatf("%s: got %p", what, res));
    end else begin
      check(res.matched && res.reason == reason && res.policy.id == id && res.policy.gen == gen,
            $sformatf(
            "%s: got reason %s policy %0d gen %0d, expected %s policy %0d gen %0d",
            what,
            res.reason.name(),
            res.policy.id,
            res.policy.gen,
            reason.name(),
            id,
            gen
            ));
    end
  endfunction

  function automatic void commit(input string what, input bit flip = 1'b1);
    ref_model::ref_note_commit_push();
    if (flip) expect_cpl(what, OP_COMMIT, '0, CODE_OK, words(32'(!ref_model::ref_epoch())));
    else expect_cpl(what, OP_COMMIT, '0, CODE_OK);
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  function automatic void test_covers();
    int unsigned lengths[$];
    check(ref_model::ref_prefix_count(0, 65535, 16) == 1, "0-65535 is one prefix");
    check(ref_model::ref_prefix_count(1, 65534, 16) == 30, "1-65534 is 30 prefixes");
    check(ref_model::ref_prefix_count(80, 80, 16) == 1, "a single port is one prefix");
    check(ref_model::ref_prefix_count(0, 6, 16) == 3, "0-6 is 3 prefixes");
    check(ref_model::ref_prefix_count(1, 510, 16) == 16, "1-510 is 16 prefixes");
    check(ref_model::ref_prefix_count(1, 32'hffff_fffe, 32) == 62, "1 to 2^32-2 is 62 prefixes");
    check(ref_model::ref_prefix_count(1, 32'h8000_0ffe, 32) == 43, "1 to 2^31+0xffe is 43 prefixes");
    check(ref_model::ref_prefix_count(0, 32'hffff_ffff, 32) == 1, "whole address space is one prefix");
    check(ref_model::ref_prefix_count(5, 4, 16) == 0, "an empty range has no cover");
    ref_model::ref_prefix_cover(1, 65534, 16, lengths);
    check(
        lengths[0] == 16 && lengths[1] == 15 && lengths[14] == 2 && lengths[15] == 2 &&
              lengths[29] == 16,
        "prefix lengths of 1-65534");
    ref_model::ref_prefix_cover(32'h0a00_0000, 32'h0a00_00ff, 32, lengths);
    check(lengths.size() == 1 && lengths[0] == 24, "a /24 range is one /24 prefix");
  endfunction

  function automatic void test_add_checks();
    spec_t spec;

    ref_model::ref_reset();
    spec = any_policy(1, ACTION_BYPASS, 10);
    spec.src_port_lo = 1;
    spec.src_port_hi = 510;
    spec.dst_port_lo = 1;
    spec.dst_port_hi = 510;
    expect_cpl("256 entries accepted", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 256));

    spec.id = 2;
    spec.src_hi = 2;
    expect_cpl("512 entries refused", OP_POLICY_ADD, add_args(spec), CODE_TOO_MANY_ENTRIES, words(
               257));
    spec = any_policy(3, ACTION_BYPASS, 10);
    spec.src_lo = 1;
    spec.src_hi = 32'h8000_0ffe;
    spec.src_port_lo = 0;
    spec.src_port_hi = 6;
    spec.dst_port_lo = 16'h7fff;
    spec.dst_port_hi = 16'h8000;
    expect_cpl("258 entries refused with 257", OP_POLICY_ADD, add_args(spec), CODE_TOO_MANY_ENTRIES,
               words(257));
    spec = any_policy(4, ACTION_BYPASS, 10);
    spec.src_lo = 1;
    spec.src_hi = 32'hffff_fffe;
    spec.dst_lo = 1;
    spec.dst_hi = 32'hffff_fffe;
    expect_cpl("62 x 62 entries saturate at 257", OP_POLICY_ADD, add_args(spec),
               CODE_TOO_MANY_ENTRIES, words(257));
    expect_refused("entry count checked", OP_POLICY_ADD, add_args(spec), CODE_TOO_MANY_ENTRIES,
                   words(256));

    // check order: BAD_FIELD before ID_IN_USE
    spec = any_policy(1, ACTION_BYPASS, 10);
    spec.action = action_e'(2'd3);
    expect_cpl("action 3", OP_POLICY_ADD, add_args(spec), CODE_BAD_FIELD);
    spec = any_policy(1, ACTION_BYPASS, 10);
    spec.dst_port_lo = 9;
    spec.dst_port_hi = 8;
    expect_cpl("port bounds reversed", OP_POLICY_ADD, add_args(spec), CODE_BAD_FIELD);
    spec = any_policy(5, ACTION_BYPASS, 10);
    spec.src_lo = 32'h0a00_0002;
    spec.src_hi = 32'h0a00_0001;
    expect_cpl("address bounds reversed", OP_POLICY_ADD, add_args(spec), CODE_BAD_FIELD);
    spec = any_policy(1, ACTION_BYPASS, 10);
    expect_cpl("id in staging", OP_POLICY_ADD, add_args(spec), CODE_ID_IN_USE);
    if (!DualStack) begin
      spec = any_policy(6, ACTION_BYPASS, 10);
      expect_cpl("IPv6 in an IPv4 build", OP_POLICY_ADD, add_args(spec) | (32'h1 << 21),
                 CODE_BAD_FIELD);
    end

    // the batch is failed now
    check(ref_model::ref_batch_failed(), "failed adds mark the batch");
    ref_model::ref_note_commit_push();
    expect_cpl("commit of a failed batch", OP_COMMIT, '0, CODE_BATCH_FAILED);
    check(ref_model::ref_epoch() == 0, "a refused commit keeps the epoch");
    expect_cpl("abort", OP_ABORT, '0, CODE_OK);
    expect_cpl("policy 1 gone after abort", OP_POLICY_READ, id_args(1), CODE_OK, '0);
    commit("empty commit", 1'b0);
    check(ref_model::ref_epoch() == 0, "an empty commit keeps the epoch");

    // On empty tables only a policy with more crowded entries than stash slots may be
    // refused. With another policy present a TABLE_FULL is taken from the block.
    spec = any_policy(7, ACTION_BYPASS, 10);
    expect_refused("TABLE_FULL of one entry on empty tables", OP_POLICY_ADD, add_args(spec),
                   CODE_TABLE_FULL);
    expect_cpl("abort after TABLE_FULL", OP_ABORT, '0, CODE_OK);
    spec.src_port_lo = 1;
    spec.src_port_hi = 510;
    spec.dst_port_lo = 1;
    spec.dst_port_hi = 510;
    check(ref_model::ref_crowded_entries(ref_model::ref_decode_add(add_args(spec)).selector) == 256,
          "16 x 16 port prefixes all crowded in the reset tuples");
    expect_cpl("TABLE_FULL of 256 crowded entries on empty tables", OP_POLICY_ADD, add_args(spec),
               CODE_TABLE_FULL);
    expect_cpl("abort after TABLE_FULL", OP_ABORT, '0, CODE_OK);
    expect_cpl("another policy", OP_POLICY_ADD, add_args(any_policy(8, ACTION_BYPASS, 10)),
               CODE_OK, add_data(0, 1));
    spec = any_policy(7, ACTION_BYPASS, 10);
    expect_cpl("possible TABLE_FULL taken", OP_POLICY_ADD, add_args(spec), CODE_TABLE_FULL);
    check(ref_model::ref_batch_failed(), "TABLE_FULL marks the batch");
    expect_cpl("abort after TABLE_FULL", OP_ABORT, '0, CODE_OK);
  endfunction

  function automatic void test_order();
    spec_t spec;
    sel_req_t req = request(0, 32'h0a00_0001, 32'h0b00_0001, 6, 1000, 80);

    ref_model::ref_reset();
    spec = any_policy(20, ACTION_DISCARD, 5);
    expect_cpl("add 20", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    spec = any_policy(10, ACTION_BYPASS, 5);
    spec.proto_any = 1'b0;
    spec.proto = 6;
    expect_cpl("add 10", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    expect_match("staged only", DIR_OUT, req, REASON_NO_MATCH);
    commit("commit two");
    check(ref_model::ref_epoch() == 1, "first commit flips to epoch 1");
    expect_match("equal priority, smaller id", DIR_OUT, req, REASON_MATCH, 10);
    req.proto = 17;
    expect_match("protocol mismatch skips 10", DIR_OUT, req, REASON_MATCH, 20);
    req.proto = 6;
    expect_match("inbound sees no outbound policy", DIR_IN, req, REASON_NO_MATCH);
    req.vrf = 1;
    expect_match("other VRF", DIR_OUT, req, REASON_NO_MATCH);
    req.vrf = 0;
    req.family = FAMILY_IPV6;
    expect_match("other family", DIR_OUT, req, REASON_NO_MATCH);
    req.family = FAMILY_IPV4;

    expect_cpl("modify 10 priority", OP_POLICY_MODIFY, modify_args(10, 0, ACTION_BYPASS, 0, 0, 1, 6
               ), CODE_OK);
    expect_match("modify unseen before commit", DIR_OUT, req, REASON_MATCH, 10);
    expect_cpl("read 10 after modify", OP_POLICY_READ, id_args(10), CODE_OK, words(
               32'h8000_0000, 22'h12_3401 + 10, 32'h8000_0000, 22'h12_3401 + 10));
    commit("commit modify");
    expect_match("modify seen after commit", DIR_OUT, req, REASON_MATCH, 20);
    check(ref_model::ref_classify(ref_version - 1, DIR_OUT, req).policy.id == 10,
          "the previous version still answers with 10");

    expect_cpl("modify without change bits", OP_POLICY_MODIFY, modify_args(
               10, 0, ACTION_BYPASS, 0, 0, 0, 6), CODE_BAD_FIELD);
    expect_cpl("abort", OP_ABORT, '0, CODE_OK);
    expect_cpl("modify action 3", OP_POLICY_MODIFY, modify_args(10, 1, action_e'(2'd3), 0, 0, 0, 0),
               CODE_BAD_FIELD);
    expect_cpl("modify absent id", OP_POLICY_MODIFY, modify_args(11, 1, ACTION_BYPASS, 0, 0, 0, 0),
               CODE_NO_POLICY);
    expect_cpl("delete absent id", OP_POLICY_DELETE, id_args(11), CODE_NO_POLICY);
    expect_cpl("abort", OP_ABORT, '0, CODE_OK);

    // generation moves on after a committed delete
    expect_cpl("delete 20", OP_POLICY_DELETE, id_args(20), CODE_OK);
    spec = any_policy(20, ACTION_DISCARD, 5);
    expect_cpl("re-add before commit", OP_POLICY_ADD, add_args(spec), CODE_ID_IN_USE);
    expect_cpl("abort", OP_ABORT, '0, CODE_OK);
    expect_cpl("delete 20 again", OP_POLICY_DELETE, id_args(20), CODE_OK);
    commit("commit delete");
    expect_cpl("read 20 gone", OP_POLICY_READ, id_args(20), CODE_OK);
    expect_cpl("re-add 20", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(1, 1));
    commit("commit re-add");
    req.proto = 17;
    expect_match("new generation", DIR_OUT, req, REASON_MATCH, 20, 1);
    expect_refused("generation checked", OP_POLICY_READ, id_args(20), CODE_OK, words(
                   32'h8100_0000, 22'h12_3401 + 20, 32'h8100_0000, 22'h12_3401 + 20));
    expect_cpl("read 20", OP_POLICY_READ, id_args(20), CODE_OK, words(
               32'h8100_0001, 22'h12_3401 + 20, 32'h8100_0001, 22'h12_3401 + 20));
  endfunction

  function automatic void test_inbound();
    spec_t spec;
    sel_req_t req = request(3, 32'h0a00_0001, 32'h0b00_0001, 50, 0, 0);
    sel_res_t res;

    ref_model::ref_reset();
    spec = any_policy(30, ACTION_PROTECT, 1);
    spec.dir = DIR_IN;
    spec.vrf = 3;
    spec.dst_lo = 32'h0b00_0000;
    spec.dst_hi = 32'h0b00_00ff;
    expect_cpl("add protect", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    spec = any_policy(31, ACTION_BYPASS, 2);
    spec.dir = DIR_IN;
    spec.vrf = 3;
    expect_cpl("add bypass", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    commit("commit inbound");

    req.owner_valid = 1'b1;
    req.owner = '{id: 30, gen: 0};
    res = now(DIR_IN, req);
    check(res.reason == REASON_MATCH && res.action == ACTION_PROTECT && res.sa == 22'h12_3401 + 30,
          $sformatf("owner match: %p", res));
    req.owner.gen = 1;
    res = now(DIR_IN, req);
    check(
        res.reason == REASON_IB_MISMATCH && res.matched && res.policy.id == 30 &&
              res.action == ACTION_DISCARD && res.sa == 0,
        $sformatf("wrong generation: %p", res));
    req.owner_valid = 1'b0;
    res = now(DIR_IN, req);
    check(res.reason == REASON_IB_CLEAR && res.matched && res.action == ACTION_DISCARD, $sformatf(
          "clear on protect: %p", res));
    res = now(DIR_OUT, req);
    check(res.reason == REASON_NO_MATCH, "outbound lookup of an inbound policy");

    req.dst_addr = 32'h0c00_0001;
    res = now(DIR_IN, req);
    check(res.reason == REASON_MATCH && res.action == ACTION_BYPASS && res.policy.id == 31,
          $sformatf("clear on bypass: %p", res));
    req.owner_valid = 1'b1;
    req.owner = '{id: 31, gen: 0};
    res = now(DIR_IN, req);
    check(res.reason == REASON_IB_MISMATCH && res.policy.id == 31, $sformatf(
          "owner on a bypass policy: %p", res));
  endfunction

  function automatic void test_tuples_and_counters();
    spec_t spec;
    args_t args;
    sel_res_t res;
    sel_req_t req = request(0, 1, 2, 6, 3, 4);

    ref_model::ref_reset();
    spec = any_policy(40, ACTION_BYPASS, 1);
    expect_cpl("add 40", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    args = '0;
    args[0] = 7;
    args[1] = 32'h0000_0008;
    expect_cpl("tuple set with a staged policy", OP_TUPLE_SET, args, CODE_TABLES_NOT_EMPTY);
    args[1] = 32'h0000_0021;
    expect_cpl("source length 33", OP_TUPLE_SET, args, CODE_BAD_FIELD);
    commit("commit 40");

    // counters: results count, a clearing read takes the value out
    res = now(DIR_OUT, req);
    ref_model::ref_count_result(res, 100);
    ref_model::ref_count_result(res, 200);
    expect_cpl("counter read", OP_COUNTER_READ, id_args(40), CODE_OK, words(2, 0, 300, 0));
    expect_refused("counter checked", OP_COUNTER_READ, id_args(40), CODE_OK, words(3, 0, 300, 0));
    expect_cpl("counter read and clear", OP_COUNTER_READ, id_args(40, 32'h8000_0000), CODE_OK,
               words(2, 0, 300, 0));
    ref_model::ref_count_result(res, 50);
    expect_cpl("counter after clear", OP_COUNTER_READ, id_args(40), CODE_OK, words(1, 0, 50, 0));

    expect_cpl("delete 40", OP_POLICY_DELETE, id_args(40), CODE_OK);
    args[1] = 32'h0000_0008;
    expect_cpl("tuple set while committed", OP_TUPLE_SET, args, CODE_TABLES_NOT_EMPTY);
    commit("commit delete");
    expect_cpl("tuple set on empty tables", OP_TUPLE_SET, args, CODE_OK);
    check(ref_model::ref_tuple(7).src_len == 8, "tuple 7 reprogrammed");
    expect_cpl("a wildcard entry may go to the stash", OP_POLICY_ADD, add_args(spec), CODE_OK,
               add_data(1, 1));
    expect_cpl("abort", OP_ABORT, '0, CODE_OK);
    spec.src_port_lo = 1;
    spec.src_port_hi = 65534;
    spec.dst_hi = 32'hdfff_ffff;
    check(ref_model::ref_homeless_entries(ref_model::ref_decode_add(add_args(spec)).selector) == 90,
          "30 x 3 entries without a tuple");
    expect_refused("90 entries without a tuple cannot be placed", OP_POLICY_ADD, add_args(spec),
                   CODE_OK, add_data(1, 90));
    expect_cpl("abort", OP_ABORT, '0, CODE_OK);
    expect_cpl("90 entries without a tuple", OP_POLICY_ADD, add_args(spec), CODE_TABLE_FULL);
    expect_cpl("abort", OP_ABORT, '0, CODE_OK);
    spec = any_policy(41, ACTION_BYPASS, 1);
    spec.src_lo = 32'h0a00_0000;
    spec.src_hi = 32'h0aff_ffff;
    spec.dst_port_lo = 80;
    spec.dst_port_hi = 80;
    check(ref_model::ref_homeless_entries(ref_model::ref_decode_add(add_args(spec)).selector) == 0,
          "a /8 source fits tuple 7");
    expect_cpl("a /8 source", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    expect_cpl("counters cleared by add", OP_COUNTER_READ, id_args(41), CODE_OK, words(0));

    expect_cpl("nop", OP_NOP, '0, CODE_OK);
    expect_refused("nop code checked", OP_NOP, '0, CODE_BAD_OPCODE);
    expect_cpl("unknown opcode", 8'h0a, '0, CODE_BAD_OPCODE);
    args = '0;
    args[3] = 4;
    expect_cpl("slot 4 of a bucket", OP_SLOT_CLEAR, args, CODE_BAD_FIELD);
    args[0] = 1;
    expect_cpl("stash slot 4", OP_SLOT_CLEAR, args, CODE_NOT_POISONED);
  endfunction

  // ---------------------------------------------------------------------------
  // SA side
  // ---------------------------------------------------------------------------

  longint unsigned sa_clock = 1000;

  // every model call happens one cycle after the last
  function automatic void tick();
    sa_clock++;
    ref_model::ref_sa_clock(sa_clock);
  endfunction

  function automatic args_t sa_add_args(input int unsigned index, input bit inbound, input bit esn,
                                        input logic [31:0] spi = 0, input int unsigned vrf = 0,
                                        input policy_ref_t owner = '0,
                                        input logic [31:0] dst = 32'h0a00_0001,
                                        input ref_sa_limits_t limits = '0);
    args_t args = '0;
    args[0] = {14'h0, esn, inbound, 2'b0, 14'(index)};
    if (inbound) begin
      args[1] = spi;
      args[2] = 32'(vrf);
      args[3] = {8'h0, owner.gen, 4'h0, owner.id};
      args[4] = dst;
    end
    args[8]  = limits.soft_packets[31:0];
    args[9]  = limits.soft_packets[63:32];
    args[10] = limits.hard_packets[31:0];
    args[11] = limits.hard_packets[63:32];
    args[12] = limits.soft_bytes[31:0];
    args[13] = limits.soft_bytes[63:32];
    args[14] = limits.hard_bytes[31:0];
    args[15] = limits.hard_bytes[63:32];
    args[16] = limits.soft_seq[31:0];
    args[17] = limits.soft_seq[63:32];
    args[18] = limits.hard_seq[31:0];
    args[19] = limits.hard_seq[63:32];
    return args;
  endfunction

  // SA_DELETE, SA_MODIFY and SA_READ take the handle in ARG0 and the rest as SA_ADD does
  function automatic args_t sa_handle_args(input sa_handle_t handle, input args_t add_args = '0);
    args_t args = add_args;
    args[0] = {10'h0, handle};
    return args;
  endfunction

  function automatic data_t handle_data(input int unsigned index, input int unsigned gen);
    return words({10'h0, 14'(index), 8'(gen)});
  endfunction

  function automatic sa_req_t sa_request(input logic [31:0] spi, input logic [31:0] seq_low,
                                         input int unsigned vrf = 0,
                                         input logic [31:0] dst = 32'h0a00_0001);
    sa_req_t req = '0;
    req.tag = next_tag++;
    req.vrf = VrfWidth'(vrf);
    req.dst_addr = dst;
    req.spi = spi;
    req.seq_low = seq_low;
    return req;
  endfunction

  function automatic sa_res_t sa_answer(input sa_req_t req, input verdict_e verdict,
                                        input sa_handle_t handle, input logic [63:0] seq,
                                        input policy_ref_t owner);
    sa_res_t res = '0;
    res.tag = req.tag;
    res.verdict = verdict;
    if (verdict != VERDICT_NO_SA) begin
      res.sa = handle;
      res.owner = owner;
    end
    res.seq = seq;
    return res;
  endfunction

  // A check with every commit before before it, on a block where every command
  // completed. seq is the answer's sequence field.
  function automatic void expect_check(input string what, input logic [31:0] spi,
                                       input logic [31:0] seq_low, input verdict_e verdict,
                                       input logic [63:0] seq, input sa_handle_t handle,
                                       input policy_ref_t owner = '0);
    sa_req_t req = sa_request(spi, seq_low);
    sa_res_t expected;
    string message;
    tick();
    check(ref_model::ref_sa_check_verify(req, sa_answer(req, verdict, handle, seq, owner), ref_model::ref_sa_responses(),
                              ref_model::ref_sa_responses(), sa_clock, sa_clock + 24, expected, message), {
          what, ": ", message});
  endfunction

  function automatic void refuse_check(input string what, input logic [31:0] spi,
                                       input logic [31:0] seq_low, input verdict_e verdict,
                                       input logic [63:0] seq, input sa_handle_t handle,
                                       input int unsigned must_see, input int unsigned may_see,
                                       input longint unsigned accept_cycle,
                                       input policy_ref_t owner = '0);
    sa_req_t req = sa_request(spi, seq_low);
    sa_res_t expected;
    string message;
    check(!ref_model::ref_sa_check_verify(req, sa_answer(req, verdict, handle, seq, owner), must_see, may_see,
                               accept_cycle, accept_cycle + 24, expected, message), {
          what, ": wrong verdict accepted"});
  endfunction

  function automatic void allow_check(input string what, input logic [31:0] spi,
                                      input logic [31:0] seq_low, input verdict_e verdict,
                                      input logic [63:0] seq, input sa_handle_t handle,
                                      input int unsigned must_see, input int unsigned may_see,
                                      input longint unsigned accept_cycle,
                                      input policy_ref_t owner = '0);
    sa_req_t req = sa_request(spi, seq_low);
    sa_res_t expected;
    string message;
    check(ref_model::ref_sa_check_verify(req, sa_answer(req, verdict, handle, seq, owner), must_see, may_see,
                              accept_cycle, accept_cycle + 24, expected, message), {
          what, ": ", message});
  endfunction

  function automatic commit_req_t commit_request(input sa_handle_t handle, input logic [63:0] seq,
                                                 input bit icv_ok = 1'b1,
                                                 input logic [15:0] length = 16'd100);
    commit_req_t req = '0;
    req.tag = next_tag++;
    req.sa = handle;
    req.seq = seq;
    req.icv_ok = icv_ok;
    req.length = length;
    return req;
  endfunction

  function automatic void expect_commit(input string what, input sa_handle_t handle,
                                        input logic [63:0] seq, input commit_status_e status,
                                        input bit icv_ok = 1'b1);
    commit_status_e expected;
    string message;
    tick();
    check(ref_model::ref_sa_commit_response(commit_request(handle, seq, icv_ok), status, sa_clock, expected, message), {
          what, ": ", message});
  endfunction

  function automatic void refuse_commit(input string what, input sa_handle_t handle,
                                        input logic [63:0] seq, input commit_status_e status);
    commit_status_e expected;
    string message;
    tick();
    ref_model::sa_save();
    check(!ref_model::ref_sa_commit_response(commit_request(handle, seq), status, sa_clock, expected, message), {
          what, ": wrong status accepted"});
    ref_model::sa_restore();
  endfunction

  function automatic void sa_cpl(input string what, input logic [7:0] opcode, input args_t args,
                                 input code_e code, input data_t data = '0);
    tick();
    expect_cpl(what, opcode, args, code, data);
  endfunction

  function automatic sel_res_t protect_result(input int unsigned policy_id,
                                              input sa_handle_t handle);
    sel_res_t res = '0;
    res.matched = 1'b1;
    res.policy = '{id: PolicyIdWidth'(policy_id), gen: '0};
    res.action = ACTION_PROTECT;
    res.reason = REASON_MATCH;
    res.sa = handle;
    return res;
  endfunction

  function automatic void expect_allocation(input string what, input sa_handle_t handle,
                                            input reason_e reason, input logic [63:0] seq,
                                            input logic [15:0] length = 16'd60);
    sel_res_t classified = protect_result(9, handle);
    sel_res_t seen = classified;
    sel_res_t expected;
    tick();
    seen.reason = reason;
    seen.seq = seq;
    if (reason != REASON_MATCH) seen.action = ACTION_DISCARD;
    check(ref_model::ref_sa_outbound_match(DIR_OUT, classified, seen, length, sa_clock, expected), $sformatf(
          "%s: %s seq %0d, expected %s seq %0d", what, reason.name(), seq, expected.reason.name(),
          expected.seq));
  endfunction

  function automatic void refuse_allocation(input string what, input sa_handle_t handle,
                                            input reason_e reason, input logic [63:0] seq);
    sel_res_t classified = protect_result(9, handle);
    sel_res_t seen = classified;
    sel_res_t expected;
    tick();
    seen.reason = reason;
    seen.seq = seq;
    if (reason != REASON_MATCH) seen.action = ACTION_DISCARD;
    check(!ref_model::ref_sa_outbound_match(DIR_OUT, classified, seen, 16'd60, sa_clock, expected), {
          what, ": wrong result accepted"});
  endfunction

  function automatic void start_sa_model();
    ref_model::ref_reset();
    ref_sa_built = 1'b1;
    sa_cpl("sync", OP_ENGINE_SYNC, '0, CODE_OK);
  endfunction

  function automatic void test_sa_commands();
    policy_ref_t owner = '{id: 12'd44, gen: 8'd2};
    sa_handle_t inbound = '{index: 14'd6, gen: 8'd0};
    sa_handle_t outbound = '{index: 14'd5, gen: 8'd0};
    args_t args;
    spec_t spec;
    ref_sa_limits_t limits = '0;

    ref_model::ref_reset();
    ref_sa_built = 1'b0;
    sa_cpl("SA_ADD without the SA side", OP_SA_ADD, '0, CODE_NOT_BUILT);
    ref_sa_built = 1'b1;

    // check order up to ENGINE_NOT_SYNCED
    sa_cpl("IPv6 inbound before sync", OP_SA_ADD, sa_add_args(6, 1, 0, 32'h100, 0, owner) |
           FamilyIpv6, DualStack ? CODE_ENGINE_NOT_SYNCED : CODE_BAD_FIELD);
    sa_cpl("add before sync", OP_SA_ADD, sa_add_args(5, 0, 1), CODE_ENGINE_NOT_SYNCED);
    sa_cpl("sync", OP_ENGINE_SYNC, '0, CODE_OK);
    args = sa_add_args(5, 0, 1) | FamilyIpv6;
    sa_cpl("outbound ignores the family bit", OP_SA_ADD, args, CODE_OK, handle_data(5, 0));
    sa_cpl("index in use", OP_SA_ADD, sa_add_args(5, 1, 0, 32'h100), CODE_ID_IN_USE);
    args = sa_add_args(6, 1, 0, 32'h100, 0, owner);
    ref_model::sa_save();
    expect_refused("new handle checked", OP_SA_ADD, args, CODE_OK, handle_data(6, 1));
    ref_model::sa_restore();
    sa_cpl("inbound add", OP_SA_ADD, args, CODE_OK, handle_data(6, 0));
    sa_cpl("key in use", OP_SA_ADD, sa_add_args(7, 1, 0, 32'h100, 0, owner), CODE_KEY_IN_USE);
    sa_cpl("other VRF is another key", OP_SA_ADD, sa_add_args(7, 1, 0, 32'h100, 1, owner), CODE_OK,
           handle_data(7, 0));

    // reads
    sa_cpl("read inbound page 0", OP_SA_READ, sa_handle_args(inbound), CODE_OK, words(
           32'hc000_0000, 32'h0002_002c, 0, 0));
    args = sa_handle_args(outbound);
    sa_cpl("read outbound page 0", OP_SA_READ, args, CODE_OK, words(32'ha000_0000, 0, 0, 0));
    args[1] = 1;
    sa_cpl("read outbound page 1", OP_SA_READ, args, CODE_OK, words(0, 0, 0, 0));
    expect_refused("read data checked", OP_SA_READ, args, CODE_OK, words(1, 0, 0, 0));
    sa_cpl("read a stale handle", OP_SA_READ, sa_handle_args('{index: 14'd5, gen: 8'd1}),
           CODE_STALE_HANDLE);
    sa_cpl("read an unused index", OP_SA_READ, sa_handle_args('{index: 14'd9, gen: 8'd0}),
           CODE_STALE_HANDLE);

    // delete: handle, then key
    args = sa_add_args(6, 1, 0, 32'h100, 0, owner);
    sa_cpl("delete with another SPI", OP_SA_DELETE, sa_handle_args(inbound, sa_add_args(
           6, 1, 0, 32'h101, 0, owner)), CODE_BAD_FIELD);
    sa_cpl("delete with a stale handle", OP_SA_DELETE, sa_handle_args('{index: 14'd6, gen: 8'd1},
                                                                       args), CODE_STALE_HANDLE);
    sa_cpl("delete inbound", OP_SA_DELETE, sa_handle_args(inbound, args), CODE_OK);
    sa_cpl("delete twice", OP_SA_DELETE, sa_handle_args(inbound, args), CODE_STALE_HANDLE);
    sa_cpl("key free after the delete", OP_SA_ADD, sa_add_args(8, 1, 0, 32'h100, 0, owner), CODE_OK,
           handle_data(8, 0));
    sa_cpl("index reused with the next generation", OP_SA_ADD, sa_add_args(6, 0, 0), CODE_OK,
           handle_data(6, 1));
    sa_cpl("delete outbound ignores the key words", OP_SA_DELETE, sa_handle_args(
           '{index: 14'd6, gen: 8'd1}, sa_add_args(6, 1, 0, 32'h555, 3, owner)), CODE_OK);
    sa_cpl("modify a stale handle", OP_SA_MODIFY, sa_handle_args('{index: 14'd6, gen: 8'd1}),
           CODE_STALE_HANDLE);
    limits.hard_packets = 2;
    sa_cpl("modify", OP_SA_MODIFY, sa_handle_args(outbound, sa_add_args(0, 0, 0, 0, 0, '0, 0, limits
           )), CODE_OK);
    check(ref_model::ref_sa_state(outbound).limits.hard_packets == 2, "modify replaces the limits");

    check(!ref_model::ref_batch_failed(), "SA commands leave the batch");

    // handle checks of outbound protect policies, after ID_IN_USE
    spec = any_policy(50, ACTION_PROTECT, 1);
    spec.sa = 22'(inbound);
    sa_cpl("stale handle", OP_POLICY_ADD, add_args(spec), CODE_STALE_HANDLE);
    spec.sa = {14'd8, 8'd0};
    sa_cpl("inbound SA", OP_POLICY_ADD, add_args(spec), CODE_WRONG_DIRECTION);
    spec.sa = 22'(outbound);
    sa_cpl("outbound SA", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    spec.sa = 22'(inbound);
    sa_cpl("id in use first", OP_POLICY_ADD, add_args(spec), CODE_ID_IN_USE);
    spec = any_policy(51, ACTION_PROTECT, 1);
    spec.dir = DIR_IN;
    spec.sa = 22'h3f_ffff;
    sa_cpl("inbound policies keep any handle", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(
           0, 1));
    spec = any_policy(52, ACTION_BYPASS, 1);
    spec.sa = 22'h3f_ffff;
    sa_cpl("bypass policies keep any handle", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1
           ));
    sa_cpl("modify to protect with a stale handle", OP_POLICY_MODIFY, modify_args(
           52, 1, ACTION_PROTECT, 0, 0, 0, 0), CODE_STALE_HANDLE);
    sa_cpl("modify to an inbound SA", OP_POLICY_MODIFY, modify_args(
           50, 0, ACTION_PROTECT, 1, {14'd8, 8'd0}, 0, 0), CODE_WRONG_DIRECTION);
    sa_cpl("modify the priority only", OP_POLICY_MODIFY, modify_args(
           52, 0, ACTION_PROTECT, 0, 0, 1, 7), CODE_OK);
    sa_cpl("modify the handle of an inbound policy", OP_POLICY_MODIFY, modify_args(
           51, 0, ACTION_PROTECT, 1, {14'd8, 8'd0}, 0, 0), CODE_OK);
    sa_cpl("abort", OP_ABORT, '0, CODE_OK);
    sa_cpl("unknown SA opcode", 8'h15, '0, CODE_BAD_OPCODE);
  endfunction

  function automatic void test_window();
    policy_ref_t owner = '{id: 12'd3, gen: 8'd1};
    sa_handle_t handle = '{index: 14'd7, gen: 8'd0};
    sa_handle_t plain = '{index: 14'd8, gen: 8'd0};

    ref_model::ref_reset();
    ref_sa_built = 1'b1;
    expect_commit("commit before sync", handle, 1, COMMIT_STALE);
    start_sa_model();
    sa_cpl("ESN SA", OP_SA_ADD, sa_add_args(7, 1, 1, 32'h700, 0, owner), CODE_OK, handle_data(7, 0));
    sa_cpl("plain SA", OP_SA_ADD, sa_add_args(8, 1, 0, 32'h800, 0, owner), CODE_OK, handle_data(8, 0
           ));

    // number 0 is never accepted; below 0 is out of range
    expect_check("zero", 32'h700, 0, VERDICT_REPLAY, 0, handle, owner);
    expect_check("high half below 0", 32'h700, 32'hffff_fff0, VERDICT_TOO_OLD, 0, handle, owner);
    expect_check("one", 32'h700, 1, VERDICT_PASS, 1, handle, owner);
    expect_commit("zero", handle, 0, COMMIT_DUPLICATE);
    expect_commit("stale handle", '{index: 14'd7, gen: 8'd4}, 1, COMMIT_STALE);
    expect_commit("outbound or unused index", '{index: 14'd9, gen: 8'd0}, 1, COMMIT_STALE);
    expect_commit("ICV failure", handle, 5, COMMIT_ICV_FAIL, 1'b0);
    expect_check("ICV failure changes nothing", 32'h700, 5, VERDICT_PASS, 5, handle, owner);
    refuse_commit("window checked", handle, 5, COMMIT_DUPLICATE);

    // Tl < W - 1 with Th = 1: the window spans the low-half wrap
    expect_commit("move to 2^32 + 16", handle, 64'h1_0000_0010, COMMIT_OK);
    expect_check("window edge below the wrap", 32'h700, 32'hffff_ff11, VERDICT_PASS,
                 64'h0_ffff_ff11, handle, owner);
    expect_check("one below the edge goes ahead", 32'h700, 32'hffff_ff10, VERDICT_PASS,
                 64'h1_ffff_ff10, handle, owner);
    expect_check("above the wrap, Th kept", 32'h700, 32'h0000_0003, VERDICT_PASS, 64'h1_0000_0003,
                 handle, owner);
    expect_check("top is a replay", 32'h700, 32'h0000_0010, VERDICT_REPLAY, 64'h1_0000_0010, handle,
                 owner);
    expect_commit("commit at the edge", handle, 64'h0_ffff_ff11, COMMIT_OK);
    expect_check("edge now a replay", 32'h700, 32'hffff_ff11, VERDICT_REPLAY, 64'h0_ffff_ff11,
                 handle, owner);
    expect_commit("edge committed twice", handle, 64'h0_ffff_ff11, COMMIT_DUPLICATE);
    expect_commit("one below the window", handle, 64'h0_ffff_ff10, COMMIT_TOO_OLD);

    // Tl >= W - 1: the high half is Th or Th + 1
    expect_commit("move to 2^33 + 0x400", handle, 64'h2_0000_0400, COMMIT_OK);
    expect_check("bottom of the window", 32'h700, 32'h0000_0301, VERDICT_PASS, 64'h2_0000_0301,
                 handle, owner);
    expect_check("below the bottom is the next epoch", 32'h700, 32'h0000_0300, VERDICT_PASS,
                 64'h3_0000_0300, handle, owner);
    expect_commit("commit 255 below the top", handle, 64'h2_0000_0301, COMMIT_OK);
    expect_commit("commit 256 below the top", handle, 64'h2_0000_0300, COMMIT_TOO_OLD);
    expect_commit("move by 16", handle, 64'h2_0000_0410, COMMIT_OK);
    expect_check("bit kept across a move", 32'h700, 32'h0000_0400, VERDICT_REPLAY, 64'h2_0000_0400,
                 handle, owner);
    expect_check("gap inside the window", 32'h700, 32'h0000_0408, VERDICT_PASS, 64'h2_0000_0408,
                 handle, owner);
    expect_commit("move by 300", handle, 64'h2_0000_053c, COMMIT_OK);
    expect_check("top after the move", 32'h700, 32'h0000_053c, VERDICT_REPLAY, 64'h2_0000_053c,
                 handle, owner);
    expect_commit("previous top left the window", handle, 64'h2_0000_0410, COMMIT_TOO_OLD);
    expect_check("below the bottom is inferred ahead", 32'h700, 32'h0000_0410, VERDICT_PASS,
                 64'h3_0000_0410, handle, owner);

    // the last high half
    expect_commit("move to the last epoch", handle, 64'hffff_ffff_ffff_ff00, COMMIT_OK);
    expect_check("last number", 32'h700, 32'hffff_ffff, VERDICT_PASS, 64'hffff_ffff_ffff_ffff,
                 handle, owner);
    expect_check("high half past 2^32-1", 32'h700, 32'h0000_0005, VERDICT_TOO_OLD, 0, handle, owner);
    expect_commit("commit of the last number", handle, 64'hffff_ffff_ffff_ffff, COMMIT_OK);
    expect_check("inside below the last", 32'h700, 32'hffff_ff01, VERDICT_PASS,
                 64'hffff_ffff_ffff_ff01, handle, owner);

    // without ESN the number is the low half
    expect_commit("plain move", plain, 1000, COMMIT_OK);
    expect_check("plain inside", 32'h800, 800, VERDICT_PASS, 800, plain, owner);
    expect_check("plain edge", 32'h800, 745, VERDICT_PASS, 745, plain, owner);
    expect_check("plain too old", 32'h800, 744, VERDICT_TOO_OLD, 0, plain, owner);
    expect_check("plain far ahead", 32'h800, 32'hffff_ffff, VERDICT_PASS, 32'hffff_ffff, plain,
                 owner);
    expect_check("unknown SPI", 32'h900, 1, VERDICT_NO_SA, 0, '0);
    refuse_check("owner checked", 32'h800, 800, VERDICT_PASS, 800, plain, ref_model::ref_sa_responses(),
                 ref_model::ref_sa_responses(), sa_clock + 1, '{id: 12'd3, gen: 8'd2});
    refuse_check("a found SA must be found", 32'h800, 800, VERDICT_NO_SA, 0, '0, ref_model::ref_sa_responses(),
                 ref_model::ref_sa_responses(), sa_clock + 1);
  endfunction

  // checks against commits and commands that overlap them
  function automatic void test_overlap();
    ref_sa_limits_t lowered = '0;
    policy_ref_t owner = '{id: 12'd3, gen: 8'd0};
    sa_handle_t handle = '{index: 14'd20, gen: 8'd0};
    sa_handle_t next = '{index: 14'd20, gen: 8'd1};
    args_t args = sa_add_args(20, 1, 0, 32'h2000, 0, owner);
    cmd_t cmd;
    int unsigned responded;
    longint unsigned accepted;

    start_sa_model();
    cmd.opcode = OP_SA_ADD;
    cmd.tag = next_tag;
    cmd.args = args;
    tick();
    accepted = sa_clock;
    ref_model::ref_sa_note_push(cmd);

    // a commit on the new SA before its completion is read shows the add
    expect_commit("commit before the completion", handle, 1, COMMIT_OK);
    sa_cpl("add completes", OP_SA_ADD, args, CODE_OK, handle_data(20, 0));
    allow_check("a check during the add may miss", 32'h2000, 1, VERDICT_NO_SA, 0, '0, 0, 0,
                accepted);
    allow_check("or find the new SA", 32'h2000, 1, VERDICT_PASS, 1, handle, 0, 0, accepted, owner);
    expect_check("after the add", 32'h2000, 1, VERDICT_REPLAY, 1, handle, owner);

    // a commit before after a check was accepted may or may not be seen
    responded = ref_model::ref_sa_responses();
    tick();
    accepted = sa_clock;
    expect_commit("commit 5", handle, 5, COMMIT_OK);
    allow_check("overlap, not seen", 32'h2000, 5, VERDICT_PASS, 5, handle, responded, responded + 1,
                accepted, owner);
    allow_check("overlap, seen", 32'h2000, 5, VERDICT_REPLAY, 5, handle, responded, responded + 1,
                accepted, owner);
    refuse_check("after the response it is seen", 32'h2000, 5, VERDICT_PASS, 5, handle, responded + 1,
                 responded + 1, sa_clock + 1, owner);
    refuse_check("not before it was accepted", 32'h2000, 5, VERDICT_REPLAY, 5, handle, responded,
                 responded, accepted, owner);

    // SA_DELETE under traffic: a commit before STALE shows the delete
    cmd.opcode = OP_SA_DELETE;
    cmd.tag = next_tag;
    cmd.args = sa_handle_args(handle, args);
    tick();
    accepted = sa_clock;
    ref_model::ref_sa_note_push(cmd);
    expect_commit("commit during the delete, still live", handle, 6, COMMIT_OK);
    expect_commit("commit during the delete, after the rewrite", handle, 7, COMMIT_STALE);
    refuse_commit("no return to the old row", handle, 8, COMMIT_OK);
    allow_check("check during the delete may find the SA", 32'h2000, 6, VERDICT_REPLAY, 6, handle,
                ref_model::ref_sa_responses(), ref_model::ref_sa_responses(), accepted, owner);
    allow_check("or miss it", 32'h2000, 6, VERDICT_NO_SA, 0, '0, ref_model::ref_sa_responses(),
                ref_model::ref_sa_responses(), accepted);
    sa_cpl("delete completes", OP_SA_DELETE, sa_handle_args(handle, args), CODE_OK);
    refuse_check("the deleted SA is not found later", 32'h2000, 6, VERDICT_REPLAY, 6, handle,
                 ref_model::ref_sa_responses(), ref_model::ref_sa_responses(), sa_clock + 1, owner);
    expect_check("missed later", 32'h2000, 6, VERDICT_NO_SA, 0, '0);
    expect_commit("the next generation is not in use", next, 1, COMMIT_STALE);
    sa_cpl("add 21", OP_SA_ADD, sa_add_args(21, 1, 0, 32'h2100), CODE_OK, handle_data(21, 0));
    refuse_commit("STALE without a delete pending", '{index: 14'd21, gen: 8'd0}, 1, COMMIT_STALE);
    expect_commit("a live SA", '{index: 14'd21, gen: 8'd0}, 1, COMMIT_OK);

    // a command placed before an earlier step that gave the same outcome either way
    start_sa_model();
    sa_cpl("outbound 30", OP_SA_ADD, sa_add_args(30, 0, 0), CODE_OK, handle_data(30, 0));
    sa_cpl("outbound 31", OP_SA_ADD, sa_add_args(31, 0, 0), CODE_OK, handle_data(31, 0));
    for (int unsigned number = 1; number <= 5; number++) begin
      expect_allocation("30 before the modify", '{index: 14'd30, gen: 8'd0}, REASON_MATCH, number);
      expect_allocation("31 before the modify", '{index: 14'd31, gen: 8'd0}, REASON_MATCH, number);
    end
    lowered.hard_seq = 3;
    cmd.opcode = OP_SA_MODIFY;
    cmd.tag = next_tag;
    cmd.args = sa_handle_args('{index: 14'd30, gen: 8'd0}, sa_add_args(0, 0, 0, 0, 0, '0, 0,
                                                                       lowered));
    tick();
    ref_model::ref_sa_note_push(cmd);
    expect_allocation("either side of the modify", '{index: 14'd30, gen: 8'd0}, REASON_MATCH, 6);
    expect_allocation("shows that the modify came first", '{index: 14'd30, gen: 8'd0},
                      REASON_SA_STOPPED, 0);
    sa_cpl("modify completes", OP_SA_MODIFY, cmd.args, CODE_OK);
    sa_cpl("modify 31", OP_SA_MODIFY, sa_handle_args('{index: 14'd31, gen: 8'd0}, sa_add_args(
           0, 0, 0, 0, 0, '0, 0, lowered)), CODE_OK);
    expect_allocation("31 after the modify", '{index: 14'd31, gen: 8'd0}, REASON_MATCH, 6);
    refuse_allocation("accepted after the completion, it must see the modify",
                      '{index: 14'd31, gen: 8'd0}, REASON_MATCH, 7);

    // after a reset, until ENGINE_SYNC
    ref_model::ref_reset();
    ref_sa_built = 1'b1;
    cmd.opcode = OP_ENGINE_SYNC;
    cmd.tag = next_tag;
    cmd.args = '0;
    tick();
    ref_model::ref_sa_note_push(cmd);
    expect_commit("stale until the sync", handle, 1, COMMIT_STALE);
    sa_cpl("sync completes", OP_ENGINE_SYNC, '0, CODE_OK);
    sa_cpl("add after the sync", OP_SA_ADD, args, CODE_OK, handle_data(20, 0));
    expect_commit("accepted once synced", handle, 1, COMMIT_OK);
  endfunction

  function automatic void test_lifetimes();
    sa_handle_t outbound = '{index: 14'd100, gen: 8'd0};
    sa_handle_t exhausted = '{index: 14'd101, gen: 8'd0};
    sa_handle_t inbound = '{index: 14'd102, gen: 8'd0};
    sa_handle_t extended = '{index: 14'd103, gen: 8'd0};
    ref_sa_limits_t limits = '0;
    ref_sa_t state;
    evt_t entry;

    start_sa_model();
    limits.soft_packets = 2;
    limits.hard_seq = 4;
    sa_cpl("outbound", OP_SA_ADD, sa_add_args(100, 0, 0, 0, 0, '0, 0, limits), CODE_OK, handle_data(
           100, 0));
    for (int unsigned number = 1; number <= 4; number++) begin
      expect_allocation($sformatf("allocation %0d", number), outbound, REASON_MATCH, number);
    end
    check(
        ref_events.size() == 2 && ref_events[0].kind == EVENT_SA_SOFT_LIMIT &&
              ref_events[1].kind == EVENT_SA_HARD_LIMIT && ref_events[1].data[0] == 32'(outbound),
        "soft limit once, then hard limit at the fourth number");
    expect_allocation("after the hard limit", outbound, REASON_SA_STOPPED, 0);
    check(ref_events.size() == 2, "no new event for a refused allocation");
    expect_allocation("stale handle", '{index: 14'd100, gen: 8'd1}, REASON_SA_STALE, 0);
    expect_allocation("inbound handle", inbound, REASON_SA_STALE, 0);
    sa_cpl("read the stopped SA", OP_SA_READ, sa_handle_args(outbound), CODE_OK, words(
           32'h9000_0000, 0, 4, 0));
    sa_cpl("read its counts", OP_SA_READ, sa_handle_args(outbound) | (args_t'(1) << 32), CODE_OK,
           words(4, 0, 240, 0));

    // owed events are matched however they arrive, and only once
    check(ref_model::ref_sa_events_owed() == 2, "two events owed");
    entry = ref_events[1];
    ref_model::ref_sa_event_seen(entry);
    ref_model::ref_sa_event_seen(entry);
    check(ref_model::ref_sa_events_owed() == 1 && ref_model::ref_sa_events_unexpected() != "", "hard limit posted twice");
    ref_model::ref_sa_event_seen(ref_events[0]);
    check(ref_model::ref_sa_events_owed() == 0, "soft limit seen");

    // the last number without ESN is 2^32-1
    sa_cpl("plain outbound", OP_SA_ADD, sa_add_args(101, 0, 0), CODE_OK, handle_data(101, 0));
    state = ref_model::ref_sa_state(exhausted);
    state.top = 64'h0000_0000_ffff_fffe;
    sa_table[exhausted.index] = state;
    expect_allocation("last number issued", exhausted, REASON_MATCH, 64'hffff_ffff);
    expect_allocation("exhaustion stops the SA", exhausted, REASON_SA_STOPPED, 0);
    check(ref_events[$].kind == EVENT_SA_SEQ_EXHAUSTED, "exhaustion posted");
    expect_allocation("exhausted stays stopped", exhausted, REASON_SA_STOPPED, 0);
    check(ref_events.size() == 3, "exhaustion posted once");
    sa_cpl("ESN outbound", OP_SA_ADD, sa_add_args(103, 0, 1), CODE_OK, handle_data(103, 0));
    state = ref_model::ref_sa_state(extended);
    state.top = 64'h0000_0000_ffff_ffff;
    sa_table[extended.index] = state;
    expect_allocation("ESN goes past 2^32-1", extended, REASON_MATCH, 64'h1_0000_0000);

    limits = '0;
    limits.hard_bytes = 250;
    sa_cpl("inbound", OP_SA_ADD, sa_add_args(102, 1, 0, 32'h102, 0, '0, 32'h0a00_0001, limits),
           CODE_OK, handle_data(102, 0));
    expect_commit("bytes 100", inbound, 1, COMMIT_OK);
    expect_commit("bytes 200", inbound, 2, COMMIT_OK);
    expect_commit("bytes 300 completes and stops", inbound, 3, COMMIT_OK);
    expect_commit("stopped before ICV", inbound, 4, COMMIT_STOPPED, 1'b0);
    expect_check("stopped check", 32'h102, 4, VERDICT_STOPPED, 0, inbound);
    check(ref_events[$].kind == EVENT_SA_HARD_LIMIT && ref_events[$].data[0] == 32'(inbound),
          "inbound hard limit posted");

    // a lowered limit takes effect at the next counted operation
    limits = '0;
    sa_cpl("inbound 104", OP_SA_ADD, sa_add_args(104, 1, 0, 32'h104), CODE_OK, handle_data(104, 0));
    expect_commit("104 first", '{index: 14'd104, gen: 8'd0}, 1, COMMIT_OK);
    expect_commit("104 second", '{index: 14'd104, gen: 8'd0}, 2, COMMIT_OK);
    limits.hard_packets = 1;
    sa_cpl("lower the hard limit", OP_SA_MODIFY, sa_handle_args('{index: 14'd104, gen: 8'd0},
                                                                sa_add_args(0, 0, 0, 0, 0, '0, 0,
                                                                            limits)), CODE_OK);
    expect_check("not stopped by the modify", 32'h104, 3, VERDICT_PASS, 3, '{index: 14'd104, gen: 8'd0
                 });
    expect_commit("the next commit completes and stops", '{index: 14'd104, gen: 8'd0}, 3, COMMIT_OK);
    expect_commit("then stopped", '{index: 14'd104, gen: 8'd0}, 4, COMMIT_STOPPED);

    // the deleted SA owes nothing
    sa_cpl("delete 104", OP_SA_DELETE, sa_handle_args('{index: 14'd104, gen: 8'd0}, sa_add_args(
           104, 1, 0, 32'h104)), CODE_OK);
    check(ref_model::ref_sa_events_owed() == 2, "events of live SAs still owed");
  endfunction

  initial begin
    test_covers();
    test_add_checks();
    test_order();
    test_inbound();
    test_tuples_and_counters();
    test_sa_commands();
    test_window();
    test_overlap();
    test_lifetimes();
    $display("%0d checks", checks);
    if (errors == 0) begin
      $display("PASS %s", TestName);
    end else begin
      $display("FAIL %s: %s", TestName, first_error);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
