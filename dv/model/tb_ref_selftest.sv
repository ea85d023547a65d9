// Directed self-test of the reference model
module tb_ref_selftest;

  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ref_pkg::*;

  localparam string TestName = "ref_selftest";

  typedef logic [CmdArgWords-1:0][31:0] args_t;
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
    check(ref_complete(cmd, seen, '0, message), {what, ": ", message});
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
    check(!ref_complete(cmd, seen, '0, message), {what, ": wrong completion accepted"});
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
    return ref_classify(ref_version, dir, req);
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
    ref_note_commit_push();
    if (flip) expect_cpl(what, OP_COMMIT, '0, CODE_OK, words(32'(!ref_epoch())));
    else expect_cpl(what, OP_COMMIT, '0, CODE_OK);
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  function automatic void test_covers();
    int unsigned lengths[$];
    check(ref_prefix_count(0, 65535, 16) == 1, "0-65535 is one prefix");
    check(ref_prefix_count(1, 65534, 16) == 30, "1-65534 is 30 prefixes");
    check(ref_prefix_count(80, 80, 16) == 1, "a single port is one prefix");
    check(ref_prefix_count(0, 6, 16) == 3, "0-6 is 3 prefixes");
    check(ref_prefix_count(1, 510, 16) == 16, "1-510 is 16 prefixes");
    check(ref_prefix_count(1, 32'hffff_fffe, 32) == 62, "1 to 2^32-2 is 62 prefixes");
    check(ref_prefix_count(1, 32'h8000_0ffe, 32) == 43, "1 to 2^31+0xffe is 43 prefixes");
    check(ref_prefix_count(0, 32'hffff_ffff, 32) == 1, "whole address space is one prefix");
    check(ref_prefix_count(5, 4, 16) == 0, "an empty range has no cover");
    ref_prefix_cover(1, 65534, 16, lengths);
    check(
        lengths[0] == 16 && lengths[1] == 15 && lengths[14] == 2 && lengths[15] == 2 &&
              lengths[29] == 16,
        "prefix lengths of 1-65534");
    ref_prefix_cover(32'h0a00_0000, 32'h0a00_00ff, 32, lengths);
    check(lengths.size() == 1 && lengths[0] == 24, "a /24 range is one /24 prefix");
  endfunction

  function automatic void test_add_checks();
    spec_t spec;

    ref_reset();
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
    check(ref_batch_failed(), "failed adds mark the batch");
    ref_note_commit_push();
    expect_cpl("commit of a failed batch", OP_COMMIT, '0, CODE_BATCH_FAILED);
    check(ref_epoch() == 0, "a refused commit keeps the epoch");
    expect_cpl("abort", OP_ABORT, '0, CODE_OK);
    expect_cpl("policy 1 gone after abort", OP_POLICY_READ, id_args(1), CODE_OK, '0);
    commit("empty commit", 1'b0);
    check(ref_epoch() == 0, "an empty commit keeps the epoch");

    // a sure TABLE_FULL, and a possible one taken from the block
    spec = any_policy(7, ACTION_BYPASS, 10);
    expect_cpl("possible TABLE_FULL taken", OP_POLICY_ADD, add_args(spec), CODE_TABLE_FULL);
    check(ref_batch_failed(), "TABLE_FULL marks the batch");
    expect_cpl("abort after TABLE_FULL", OP_ABORT, '0, CODE_OK);
  endfunction

  function automatic void test_order();
    spec_t spec;
    sel_req_t req = request(0, 32'h0a00_0001, 32'h0b00_0001, 6, 1000, 80);

    ref_reset();
    spec = any_policy(20, ACTION_DISCARD, 5);
    expect_cpl("add 20", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    spec = any_policy(10, ACTION_BYPASS, 5);
    spec.proto_any = 1'b0;
    spec.proto = 6;
    expect_cpl("add 10", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    expect_match("staged only", DIR_OUT, req, REASON_NO_MATCH);
    commit("commit two");
    check(ref_epoch() == 1, "first commit flips to epoch 1");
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
    check(ref_classify(ref_version - 1, DIR_OUT, req).policy.id == 10,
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

    ref_reset();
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

    ref_reset();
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
    ref_count_result(res, 100);
    ref_count_result(res, 200);
    expect_cpl("counter read", OP_COUNTER_READ, id_args(40), CODE_OK, words(2, 0, 300, 0));
    expect_refused("counter checked", OP_COUNTER_READ, id_args(40), CODE_OK, words(3, 0, 300, 0));
    expect_cpl("counter read and clear", OP_COUNTER_READ, id_args(40, 32'h8000_0000), CODE_OK,
               words(2, 0, 300, 0));
    ref_count_result(res, 50);
    expect_cpl("counter after clear", OP_COUNTER_READ, id_args(40), CODE_OK, words(1, 0, 50, 0));

    expect_cpl("delete 40", OP_POLICY_DELETE, id_args(40), CODE_OK);
    args[1] = 32'h0000_0008;
    expect_cpl("tuple set while committed", OP_TUPLE_SET, args, CODE_TABLES_NOT_EMPTY);
    commit("commit delete");
    expect_cpl("tuple set on empty tables", OP_TUPLE_SET, args, CODE_OK);
    check(ref_tuple(7).src_len == 8, "tuple 7 reprogrammed");
    expect_cpl("a wildcard entry may go to the stash", OP_POLICY_ADD, add_args(spec), CODE_OK,
               add_data(1, 1));
    expect_cpl("abort", OP_ABORT, '0, CODE_OK);
    spec.src_port_lo = 1;
    spec.src_port_hi = 65534;
    spec.dst_hi = 32'hdfff_ffff;
    check(ref_homeless_entries(ref_decode_add(add_args(spec)).selector) == 90,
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
    check(ref_homeless_entries(ref_decode_add(add_args(spec)).selector) == 0,
          "a /8 source fits tuple 7");
    expect_cpl("a /8 source", OP_POLICY_ADD, add_args(spec), CODE_OK, add_data(0, 1));
    expect_cpl("counters cleared by add", OP_COUNTER_READ, id_args(41), CODE_OK, words(0));

    expect_cpl("nop", OP_NOP, '0, CODE_OK);
    expect_refused("nop code checked", OP_NOP, '0, CODE_BAD_OPCODE);
    expect_cpl("unknown opcode", 8'h0a, '0, CODE_BAD_OPCODE);
    expect_cpl("SA command", OP_SA_ADD, '0, CODE_NOT_BUILT);
    args = '0;
    args[3] = 4;
    expect_cpl("slot 4 of a bucket", OP_SLOT_CLEAR, args, CODE_BAD_FIELD);
    args[0] = 1;
    expect_cpl("stash slot 4", OP_SLOT_CLEAR, args, CODE_NOT_POISONED);
  endfunction

  // ---------------------------------------------------------------------------
  // SA state
  // ---------------------------------------------------------------------------

  function automatic void expect_check(input string what, input sa_handle_t handle,
                                       input logic [31:0] seq_low, input verdict_e verdict,
                                       input logic [63:0] seq);
    logic [63:0] full;
    verdict_e got = ref_sa_check(handle, seq_low, full);
    check(got == verdict && full == seq, $sformatf(
          "%s: %s at 0x%016x, expected %s at 0x%016x", what, got.name(), full, verdict.name(), seq
          ));
  endfunction

  function automatic void expect_commit(input string what, input sa_handle_t handle,
                                        input logic [63:0] seq, input commit_status_e status,
                                        input bit icv_ok = 1'b1);
    commit_status_e got = ref_sa_commit(handle, seq, icv_ok, 16'd100);
    check(got == status, $sformatf("%s: %s, expected %s", what, got.name(), status.name()));
  endfunction

  function automatic void test_window();
    sa_handle_t handle = '{index: 14'd7, gen: 8'd3};
    sa_handle_t plain = '{index: 14'd8, gen: 8'd1};

    ref_reset();
    check(ref_sa_add(handle, 1, 1, '0) == CODE_ENGINE_NOT_SYNCED, "SA add before sync");
    expect_commit("commit before sync", handle, 1, COMMIT_STALE);
    ref_sa_sync();
    check(ref_sa_add(handle, 1, 1, '0) == CODE_OK, "SA add");
    check(ref_sa_add(plain, 1, 0, '0) == CODE_OK, "SA add without ESN");

    // number 0 is never accepted
    expect_check("zero", handle, 0, VERDICT_REPLAY, 0);
    expect_commit("zero", handle, 0, COMMIT_DUPLICATE);
    expect_commit("stale handle", '{index: 14'd7, gen: 8'd4}, 1, COMMIT_STALE);
    expect_commit("ICV failure", handle, 5, COMMIT_ICV_FAIL, 1'b0);
    expect_check("ICV failure changes nothing", handle, 5, VERDICT_PASS, 5);

    // Tl < W - 1 with Th = 1: the window spans the low-half wrap
    expect_commit("move to 2^32 + 16", handle, 64'h1_0000_0010, COMMIT_OK);
    expect_check("window edge below the wrap", handle, 32'hffff_ff11, VERDICT_PASS,
                 64'h0_ffff_ff11);
    expect_check("one below the edge goes ahead", handle, 32'hffff_ff10, VERDICT_PASS,
                 64'h1_ffff_ff10);
    expect_check("above the wrap, Th kept", handle, 32'h0000_0003, VERDICT_PASS, 64'h1_0000_0003);
    expect_check("top is a replay", handle, 32'h0000_0010, VERDICT_REPLAY, 64'h1_0000_0010);
    expect_commit("commit at the edge", handle, 64'h0_ffff_ff11, COMMIT_OK);
    expect_check("edge now a replay", handle, 32'hffff_ff11, VERDICT_REPLAY, 64'h0_ffff_ff11);
    expect_commit("edge committed twice", handle, 64'h0_ffff_ff11, COMMIT_DUPLICATE);
    expect_commit("one below the window", handle, 64'h0_ffff_ff10, COMMIT_TOO_OLD);

    // Tl >= W - 1: the high half is Th or Th + 1
    expect_commit("move to 2^33 + 0x400", handle, 64'h2_0000_0400, COMMIT_OK);
    expect_check("bottom of the window", handle, 32'h0000_0301, VERDICT_PASS, 64'h2_0000_0301);
    expect_check("below the bottom is the next epoch", handle, 32'h0000_0300, VERDICT_PASS,
                 64'h3_0000_0300);
    expect_commit("commit 255 below the top", handle, 64'h2_0000_0301, COMMIT_OK);
    expect_commit("commit 256 below the top", handle, 64'h2_0000_0300, COMMIT_TOO_OLD);
    expect_commit("move by 16", handle, 64'h2_0000_0410, COMMIT_OK);
    expect_check("bit kept across a move", handle, 32'h0000_0400, VERDICT_REPLAY, 64'h2_0000_0400);
    expect_check("gap inside the window", handle, 32'h0000_0408, VERDICT_PASS, 64'h2_0000_0408);
    expect_commit("move by 300", handle, 64'h2_0000_053c, COMMIT_OK);
    expect_check("top after the move", handle, 32'h0000_053c, VERDICT_REPLAY, 64'h2_0000_053c);
    expect_commit("previous top left the window", handle, 64'h2_0000_0410, COMMIT_TOO_OLD);
    expect_check("below the bottom is inferred ahead", handle, 32'h0000_0410, VERDICT_PASS,
                 64'h3_0000_0410);

    // without ESN the number is the low half
    expect_commit("plain move", plain, 1000, COMMIT_OK);
    expect_check("plain inside", plain, 800, VERDICT_PASS, 800);
    expect_check("plain edge", plain, 745, VERDICT_PASS, 745);
    expect_check("plain too old", plain, 744, VERDICT_TOO_OLD, 744);
    expect_check("unknown SA", '{index: 14'd9, gen: 8'd0}, 1, VERDICT_NO_SA, 0);
  endfunction

  function automatic void test_lifetimes();
    sa_handle_t outbound = '{index: 14'd100, gen: 8'd1};
    sa_handle_t exhausted = '{index: 14'd101, gen: 8'd1};
    sa_handle_t inbound = '{index: 14'd102, gen: 8'd1};
    ref_sa_limits_t limits = '0;
    ref_sa_t state;
    logic [63:0] seq;
    reason_e reason;

    ref_reset();
    ref_sa_sync();
    limits.soft_packets = 2;
    limits.hard_seq = 4;
    void'(ref_sa_add(outbound, 0, 0, limits));
    for (int unsigned number = 1; number <= 4; number++) begin
      reason = ref_sa_allocate(outbound, 16'd60, seq);
      check(reason == REASON_MATCH && seq == number, $sformatf(
            "allocation %0d gave %s %0d", number, reason.name(), seq));
    end
    check(
        ref_events.size() == 2 && ref_events[0].kind == EVENT_SA_SOFT_LIMIT &&
              ref_events[1].kind == EVENT_SA_HARD_LIMIT && ref_events[1].data[0] == 32'(outbound),
        "soft limit once, then hard limit at the fourth number");
    reason = ref_sa_allocate(outbound, 16'd60, seq);
    check(reason == REASON_SA_STOPPED && seq == 0, "allocation after the hard limit");
    check(ref_events.size() == 2, "no event for a refused allocation");

    // the last number without ESN is 2^32-1
    void'(ref_sa_add(exhausted, 0, 0, '0));
    state = ref_sa_state(exhausted);
    state.top = 64'h0000_0000_ffff_fffe;
    sa_table[exhausted.index] = state;
    reason = ref_sa_allocate(exhausted, 16'd60, seq);
    check(reason == REASON_MATCH && seq == 64'hffff_ffff, "last number issued");
    reason = ref_sa_allocate(exhausted, 16'd60, seq);
    check(reason == REASON_SA_STOPPED && ref_events[$].kind == EVENT_SA_SEQ_EXHAUSTED,
          "exhaustion stops the SA");
    reason = ref_sa_allocate(exhausted, 16'd60, seq);
    check(reason == REASON_SA_STOPPED && ref_events.size() == 3, "exhaustion posted once");

    limits = '0;
    limits.hard_bytes = 250;
    void'(ref_sa_add(inbound, 1, 0, limits));
    expect_commit("bytes 100", inbound, 1, COMMIT_OK);
    expect_commit("bytes 200", inbound, 2, COMMIT_OK);
    expect_commit("bytes 300 completes and stops", inbound, 3, COMMIT_OK);
    expect_commit("stopped", inbound, 4, COMMIT_STOPPED);
    expect_check("stopped check", inbound, 4, VERDICT_STOPPED, 0);
  endfunction

  initial begin
    test_covers();
    test_add_checks();
    test_order();
    test_inbound();
    test_tuples_and_counters();
    test_window();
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
