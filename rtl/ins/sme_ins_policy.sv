// Per-policy commands of the inserter
//
// sme_ins_cmd starts us for POLICY_ADD, POLICY_DELETE, POLICY_MODIFY, POLICY_READ and
// COUNTER_READ, and we finish with a code and data words for its completion. Staging commands
// read the action row first, check an outbound protect policy's SA handle with the SA command
// engine, expand the selector through sme_r2p and hand the entries to the placement engine (add)
// or the entry walk (delete, modify, rollback), and write the descriptor and the action copy last.
// A delete or modify whose action row reads back uncorrectable, or lost its copies to an aborted
// repair, writes the row whole at the end instead, and SLOT_CLEAR of an action or counter row runs
// here as well.
`include "sme_assert.svh"

module sme_ins_policy
  import sme_cfg_pkg::*;
  import sme_pkg::*;
  import sme_ins_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // command
    input  logic                                      start_i,
    input  opcode_e                                   start_opcode_i,
    input  opcode_e                                   opcode_i,
    // the policy commands leave some argument bits reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [ArgWordsUsed-1:0][         31:0] args_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      stage_epoch_i,
    output logic                                      done_o,
    output code_e                                     code_o,
    output logic    [CplDataWords-1:0][         31:0] data_o,
    output logic                                      count_up_o,
    output logic                                      count_down_o,
    output logic    [PolicyIdWidth-1:0]               policy_id_o,
    output logic    [    PrioWidth-1:0]               prio_o,

    // range expansion
    output logic                                r2p_start_o,
    input  logic                                r2p_ready_i,
    output selector_t                           r2p_selector_o,
    input  logic                                r2p_count_valid_i,
    input  logic      [ExpansionCountWidth-1:0] r2p_count_i,
    input  logic                                r2p_too_many_i,

    // SA handle check
    output logic       hcheck_valid_o,
    input  logic       hcheck_ready_i,
    output sa_handle_t hcheck_sa_o,
    input  logic       hcheck_rsp_valid_i,
    input  code_e      hcheck_code_i,

    // action table maintenance
    output logic     act_req_valid_o,
    input  logic     act_req_ready_i,
    output act_req_t act_req_o,
    input  logic     act_rsp_valid_i,
    input  act_rsp_t act_rsp_i,

    // placement engine
    output logic                           place_start_o,
    input  logic                           place_done_i,
    input  logic                           place_full_i,
    input  logic [ExpansionCountWidth-1:0] place_placed_i,
    input  logic [ExpansionCountWidth-1:0] place_stashed_i,

    // entry walk
    output logic                                 walk_start_o,
    output walk_mode_e                           walk_mode_o,
    output logic       [ExpansionCountWidth-1:0] walk_limit_o,
    output logic                                 walk_write_valid_o,
    output logic       [          PrioWidth-1:0] walk_write_prio_o,
    input  logic                                 walk_done_i,
    input  logic                                 walk_ecc_error_i,
    input  logic       [ExpansionCountWidth-1:0] walk_failed_index_i,
    input  logic                                 walk_prio_valid_i,
    input  logic       [          PrioWidth-1:0] walk_prio_i
);

  typedef enum logic [3:0] {
    P_IDLE,
    P_SLOT_TABLE,
    P_ROW_READ,
    P_DESC_READ,
    P_HCHECK,
    P_EXPAND,
    P_COUNT,
    P_PLACE,
    P_WALK,
    P_DESC_WRITE,
    P_COPY_WRITE,
    P_COUNTER_CLEAR,
    P_COUNTER_READ
  } policy_state_e;

  // expansions of one command
  typedef enum logic [2:0] {
    PASS_PLACE,
    PASS_ROLLBACK,
    PASS_CHECK,
    PASS_WRITE,
    PASS_RESTORE
  } pass_e;

  localparam int unsigned TooManyCount = MaxExpansion + 1;
  localparam int unsigned SaIndexLsb = SaGenWidth;
  localparam logic [1:0] SlotTableCounter = 2'd2;

  policy_state_e                                         state_q;
  policy_state_e                                         state_d;
  pass_e                                                 pass_q;
  pass_e                                                 pass_d;

  action_row_t                                           row_q;
  logic                                                  unreadable_q;
  logic                                                  repair_q;
  logic                                                  repair_d;
  logic                                                  found_q;
  selector_t                                             selector_q;
  logic          [     PolicyGenWidth-1:0]               gen_q;
  logic          [ExpansionCountWidth-1:0]               count_q;
  logic          [ExpansionCountWidth-1:0]               placed_q;
  logic          [ExpansionCountWidth-1:0]               stashed_q;
  logic          [ExpansionCountWidth-1:0]               restore_limit_q;
  logic          [          PrioWidth-1:0]               saved_prio_q;

  logic                                                  finish;
  code_e                                                 finish_code;
  logic          [       CplDataWords-1:0][        31:0] finish_data;

  logic                                                  r2p_start_q;
  logic                                                  place_start;
  logic                                                  walk_start;

  // act client
  logic                                                  act_valid_q;
  logic                                                  act_wait_q;
  act_req_t                                              act_req_q;
  logic                                                  act_issue;
  act_req_t                                              act_next;
  logic                                                  act_busy;
  logic                                                  act_done;

  // SA handle check client
  logic                                                  hcheck_valid_q;
  logic                                                  hcheck_wait_q;
  sa_handle_t                                            hcheck_sa_q;
  logic                                                  hcheck_issue;
  sa_handle_t                                            hcheck_next;
  logic                                                  hcheck_done;

  // ---------------------------------------------------------------------------
  // Command fields
  // ---------------------------------------------------------------------------

  logic          [      PolicyIdWidth-1:0]               policy_id;
  action_e                                               arg_action;
  logic          [          PrioWidth-1:0]               arg_prio;
  sa_handle_t                                            arg_sa;
  logic                                                  change_action;
  logic                                                  change_sa;
  logic                                                  change_prio;
  logic                                                  counter_clear;
  logic          [     PolicyGenWidth-1:0]               arg_gen;
  logic                                                  slot_clear;
  logic          [      PolicyIdWidth-1:0]               slot_policy_id;
  logic                                                  slot_counter;
  selector_t                                             arg_selector;

  // an address field is four words, most significant first, and a narrow address is the top
  function automatic logic [AddrWidth-1:0] arg_address(logic [127:0] words);
    return AddrWidth'(words >> (128 - AddrWidth));
  endfunction

  function automatic logic [31:0] copy_word(logic present, action_e action,
                                            logic [PolicyGenWidth-1:0] gen);
    logic [31:0] word;
    word        = '0;
    word[31]    = present;
    word[25:24] = action;
    word[7:0]   = 8'(gen);
    return word;
  endfunction

  function automatic logic [31:0] handle_word(sa_handle_t handle);
    logic [31:0] word;
    word = '0;
    word[SaIndexLsb+:SaIndexWidth] = handle.index;
    word[SaGenWidth-1:0] = handle.gen;
    return word;
  endfunction

  assign policy_id     = args_i[0][PolicyIdWidth-1:0];
  assign arg_action    = action_e'(args_i[0][17:16]);
  assign arg_prio      = args_i[1][PrioWidth-1:0];
  assign arg_sa.index  = args_i[3][SaIndexLsb+:SaIndexWidth];
  assign arg_sa.gen    = args_i[3][SaGenWidth-1:0];
  assign change_action = args_i[0][28];
  assign change_sa     = args_i[0][29];
  assign change_prio   = args_i[0][30];
  assign counter_clear = args_i[0][31];
  assign arg_gen       = args_i[2][PolicyGenWidth-1:0];

  // SLOT_CLEAR of a row names the table in ARG0 and the policy in ARG1
  assign slot_clear     = opcode_i == OP_SLOT_CLEAR;
  assign slot_policy_id = args_i[1][PolicyIdWidth-1:0];
  assign slot_counter   = args_i[0][2:1] == SlotTableCounter;

  always_comb begin
    arg_selector.dir         = dir_e'(args_i[0][20]);
    arg_selector.family      = family_e'(args_i[0][21]);
    arg_selector.proto_any   = args_i[0][24];
    arg_selector.vrf         = args_i[2][VrfWidth-1:0];
    arg_selector.proto       = args_i[2][23:16];
    arg_selector.src_port_lo = args_i[4][15:0];
    arg_selector.src_port_hi = args_i[4][31:16];
    arg_selector.dst_port_lo = args_i[5][15:0];
    arg_selector.dst_port_hi = args_i[5][31:16];
    arg_selector.src_lo      = arg_address({args_i[6], args_i[7], args_i[8], args_i[9]});
    arg_selector.src_hi      = arg_address({args_i[10], args_i[11], args_i[12], args_i[13]});
    arg_selector.dst_lo      = arg_address({args_i[14], args_i[15], args_i[16], args_i[17]});
    arg_selector.dst_hi      = arg_address({args_i[18], args_i[19], args_i[20], args_i[21]});
  end

  // ---------------------------------------------------------------------------
  // Clients
  // ---------------------------------------------------------------------------

  assign act_busy    = act_valid_q || act_wait_q;
  assign act_done    = act_wait_q && act_rsp_valid_i;
  assign hcheck_done = hcheck_wait_q && hcheck_rsp_valid_i;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  action_copy_t stage_copy;
  logic         rsp_stage_present;
  action_e      rsp_stage_action;
  logic         rsp_other_present;
  logic         add_needs_check;
  logic         modify_may_check;
  logic         modify_needs_check;
  logic         rsp_marked;
  logic         rsp_lost;
  logic         find_entries;
  logic         held;
  logic         other_held;

  assign stage_copy        = row_q.copy[stage_epoch_i];
  assign rsp_stage_present = act_rsp_i.row.copy[stage_epoch_i].present;
  assign rsp_stage_action  = act_rsp_i.row.copy[stage_epoch_i].action;
  assign rsp_other_present = act_rsp_i.row.copy[!stage_epoch_i].present;
  assign rsp_marked        = act_rsp_i.row.mark.repaired || act_rsp_i.row.mark.held;

  // A held row that no repair of this batch wrote lost both copies when its repair was aborted,
  // and it is repaired again like an uncorrectable one
  assign rsp_lost = act_rsp_i.row.mark.held && !act_rsp_i.row.mark.repaired;

  // Presence was in the unreadable row, so its repair looks for the policy's entries, and finding
  // any holds the id. A lost row says so itself.
  assign find_entries = repair_q && unreadable_q;
  assign held         = unreadable_q ? found_q : row_q.mark.held;
  assign other_held   = row_q.copy[!stage_epoch_i].present || row_q.mark.held;

  // The SA handle is checked only where the policy will be outbound with action protect. A
  // modify does not carry the direction, so it reads the descriptor for it.
  assign add_needs_check = arg_selector.dir == DIR_OUT && arg_action == ACTION_PROTECT;
  assign modify_may_check = (change_action || change_sa) &&
      (change_action ? arg_action : rsp_stage_action) == ACTION_PROTECT;
  assign modify_needs_check = opcode_i == OP_POLICY_MODIFY && (change_action || change_sa) &&
      (change_action ? arg_action : stage_copy.action) == ACTION_PROTECT &&
      act_rsp_i.desc.selector.dir == DIR_OUT;

  always_comb begin
    hcheck_next = arg_sa;
    if (opcode_i == OP_POLICY_MODIFY && !change_sa) begin
      hcheck_next = stage_copy.sa;
    end
  end

  always_comb begin
    state_d        = state_q;
    pass_d         = pass_q;
    repair_d       = repair_q;
    finish         = 1'b0;
    finish_code    = CODE_OK;
    finish_data    = '0;
    act_issue      = 1'b0;
    act_next       = '0;
    hcheck_issue   = 1'b0;
    place_start    = 1'b0;
    walk_start     = 1'b0;

    act_next.id    = slot_clear ? slot_policy_id : policy_id;
    act_next.epoch = stage_epoch_i;

    unique case (state_q)
      P_IDLE: begin
        if (start_i) begin
          repair_d = 1'b0;
          unique case (start_opcode_i)
            OP_COUNTER_READ: state_d = P_COUNTER_READ;
            OP_SLOT_CLEAR:   state_d = P_SLOT_TABLE;
            default:         state_d = P_ROW_READ;
          endcase
        end
      end

      // The argument registers load as we start, so the table is picked a cycle later
      P_SLOT_TABLE: begin
        state_d = slot_counter ? P_COUNTER_READ : P_ROW_READ;
      end

      // Action row: presence, generation and the ECC check of the command's own row
      P_ROW_READ: begin
        act_next.op = ACT_OP_READ;
        act_issue   = !act_busy;
        if (act_done) begin
          if (act_rsp_i.uncorrectable) begin
            // Repairs skip the presence check, because presence is in the lost row. A modify
            // must give both the action and the SA handle, since nothing of the row survives.
            unique case (opcode_i)
              OP_SLOT_CLEAR: begin
                repair_d = 1'b1;
                state_d  = P_COPY_WRITE;
              end
              OP_POLICY_DELETE: begin
                repair_d = 1'b1;
                state_d  = P_DESC_READ;
              end
              OP_POLICY_MODIFY: begin
                if (change_action && change_sa) begin
                  repair_d = 1'b1;
                  state_d  = P_DESC_READ;
                end else begin
                  finish      = 1'b1;
                  finish_code = CODE_ECC_ERROR;
                end
              end
              default: begin
                finish      = 1'b1;
                finish_code = CODE_ECC_ERROR;
              end
            endcase
          end else begin
            unique case (opcode_i)
              OP_POLICY_ADD: begin
                if (rsp_stage_present || rsp_other_present || rsp_marked) begin
                  finish      = 1'b1;
                  finish_code = CODE_ID_IN_USE;
                end else if (add_needs_check) begin
                  state_d = P_HCHECK;
                end else begin
                  pass_d  = PASS_PLACE;
                  state_d = P_EXPAND;
                end
              end
              OP_SLOT_CLEAR: begin
                finish      = 1'b1;
                finish_code = CODE_NOT_POISONED;
              end
              OP_POLICY_DELETE, OP_POLICY_MODIFY: begin
                repair_d = rsp_lost;
                if (!rsp_stage_present && !rsp_lost) begin
                  finish      = 1'b1;
                  finish_code = CODE_NO_POLICY;
                end else if (rsp_lost && opcode_i == OP_POLICY_MODIFY &&
                             !(change_action && change_sa)) begin
                  finish      = 1'b1;
                  finish_code = CODE_ECC_ERROR;
                end else if (opcode_i == OP_POLICY_DELETE || change_prio || modify_may_check) begin
                  state_d = P_DESC_READ;
                end else begin
                  state_d = P_COPY_WRITE;
                end
              end
              default: begin
                finish = 1'b1;
                finish_data[0] = copy_word(
                  act_rsp_i.row.copy[0].present,
                  act_rsp_i.row.copy[0].action,
                  act_rsp_i.row.copy[0].gen
                );
                finish_data[1] = handle_word(act_rsp_i.row.copy[0].sa);
                finish_data[2] = copy_word(
                  act_rsp_i.row.copy[1].present,
                  act_rsp_i.row.copy[1].action,
                  act_rsp_i.row.copy[1].gen
                );
                finish_data[3] = handle_word(act_rsp_i.row.copy[1].sa);
              end
            endcase
          end
        end
      end

      P_DESC_READ: begin
        act_next.op = ACT_OP_DESC_READ;
        act_issue   = !act_busy;
        if (act_done) begin
          if (act_rsp_i.uncorrectable) begin
            finish      = 1'b1;
            finish_code = CODE_ECC_ERROR;
          end else if (modify_needs_check) begin
            state_d = P_HCHECK;
          end else if (opcode_i == OP_POLICY_DELETE || change_prio || find_entries) begin
            pass_d  = PASS_CHECK;
            state_d = P_EXPAND;
          end else begin
            state_d = P_COPY_WRITE;
          end
        end
      end

      // The SA command engine answers OK, STALE_HANDLE or WRONG_DIRECTION
      P_HCHECK: begin
        hcheck_issue = !hcheck_valid_q && !hcheck_wait_q;
        if (hcheck_done) begin
          if (hcheck_code_i != CODE_OK) begin
            finish      = 1'b1;
            finish_code = hcheck_code_i;
          end else if (opcode_i == OP_POLICY_ADD) begin
            pass_d  = PASS_PLACE;
            state_d = P_EXPAND;
          end else if (change_prio || find_entries) begin
            pass_d  = PASS_CHECK;
            state_d = P_EXPAND;
          end else begin
            state_d = P_COPY_WRITE;
          end
        end
      end

      P_EXPAND: begin
        if (r2p_ready_i && !r2p_start_q) begin
          state_d = P_COUNT;
        end
      end

      P_COUNT: begin
        if (r2p_count_valid_i) begin
          if (r2p_too_many_i) begin
            // A stored descriptor always expanded before, so only an add can land here
            finish      = 1'b1;
            finish_code = (pass_q == PASS_PLACE) ? CODE_TOO_MANY_ENTRIES : CODE_ECC_ERROR;
            if (pass_q == PASS_PLACE) begin
              finish_data[0] = 32'(r2p_count_i) > TooManyCount ? TooManyCount : 32'(r2p_count_i);
            end
          end else if (pass_q == PASS_PLACE) begin
            place_start = 1'b1;
            state_d     = P_PLACE;
          end else begin
            walk_start = 1'b1;
            state_d    = P_WALK;
          end
        end
      end

      P_PLACE: begin
        if (place_done_i) begin
          if (!place_full_i) begin
            state_d = P_DESC_WRITE;
          end else if (place_placed_i == '0) begin
            finish      = 1'b1;
            finish_code = CODE_TABLE_FULL;
          end else begin
            pass_d  = PASS_ROLLBACK;
            state_d = P_EXPAND;
          end
        end
      end

      P_WALK: begin
        if (walk_done_i) begin
          unique case (pass_q)
            PASS_CHECK: begin
              if (walk_ecc_error_i) begin
                finish      = 1'b1;
                finish_code = CODE_ECC_ERROR;
              end else if (opcode_i == OP_POLICY_DELETE || change_prio) begin
                pass_d  = PASS_WRITE;
                state_d = P_EXPAND;
              end else begin
                state_d = P_COPY_WRITE;
              end
            end
            PASS_WRITE: begin
              if (walk_ecc_error_i) begin
                pass_d  = PASS_RESTORE;
                state_d = P_EXPAND;
              end else if (opcode_i == OP_POLICY_DELETE) begin
                state_d = P_COPY_WRITE;
              end else begin
                state_d = P_DESC_WRITE;
              end
            end
            PASS_RESTORE: begin
              finish      = 1'b1;
              finish_code = CODE_ECC_ERROR;
            end
            default: begin
              finish      = 1'b1;
              finish_code = CODE_TABLE_FULL;
            end
          endcase
        end
      end

      P_DESC_WRITE: begin
        act_next.op            = ACT_OP_DESC_WRITE;
        act_next.desc.selector = selector_q;
        act_next.desc.prio     = arg_prio;
        act_issue              = !act_busy;
        if (act_done) begin
          if (opcode_i == OP_POLICY_ADD || change_action || change_sa) begin
            state_d = P_COPY_WRITE;
          end else begin
            finish = 1'b1;
          end
        end
      end

      P_COPY_WRITE: begin
        act_next.op   = ACT_OP_WRITE_COPY;
        act_next.copy = stage_copy;
        unique case (opcode_i)
          OP_POLICY_ADD: begin
            act_next.copy.present = 1'b1;
            act_next.copy.action  = arg_action;
            act_next.copy.sa      = arg_sa;
            act_next.copy.gen     = gen_q;
          end
          OP_POLICY_DELETE: begin
            act_next.copy.present = 1'b0;
          end
          default: begin
            if (change_action) begin
              act_next.copy.action = arg_action;
            end
            if (change_sa) begin
              act_next.copy.sa = arg_sa;
            end
          end
        endcase
        if (repair_q) begin
          act_next.op            = ACT_OP_WRITE_ROW;
          act_next.copy          = '0;
          act_next.copy.present  = opcode_i == OP_POLICY_MODIFY;
          act_next.copy.gen      = arg_gen;
          act_next.mark.repaired = !slot_clear;
          act_next.mark.held     = !slot_clear && held;
          if (opcode_i == OP_POLICY_MODIFY) begin
            act_next.copy.action = arg_action;
            act_next.copy.sa     = arg_sa;
          end
        end
        act_issue = !act_busy;
        if (act_done) begin
          if (opcode_i == OP_POLICY_ADD) begin
            state_d = P_COUNTER_CLEAR;
          end else begin
            finish = 1'b1;
          end
        end
      end

      P_COUNTER_CLEAR: begin
        act_next.op = ACT_OP_COUNTER_CLEAR;
        act_issue   = !act_busy;
        if (act_done) begin
          finish = 1'b1;
          if (opcode_i == OP_POLICY_ADD) begin
            finish_data[0] = 32'(gen_q);
            finish_data[1] = 32'(count_q);
            finish_data[2] = 32'(stashed_q);
          end
        end
      end

      // SLOT_CLEAR reads a counter row without clearing it, to refuse a correct one
      P_COUNTER_READ: begin
        act_next.op    = ACT_OP_COUNTER_READ;
        act_next.clear = counter_clear && !slot_clear;
        act_issue      = !act_busy;
        if (act_done && slot_clear) begin
          if (act_rsp_i.uncorrectable) begin
            state_d = P_COUNTER_CLEAR;
          end else begin
            finish      = 1'b1;
            finish_code = CODE_NOT_POISONED;
          end
        end else if (act_done) begin
          finish = 1'b1;
          if (act_rsp_i.uncorrectable) begin
            finish_code = CODE_ECC_ERROR;
          end else begin
            finish_data[0] = act_rsp_i.packets[31:0];
            finish_data[1] = act_rsp_i.packets[63:32];
            finish_data[2] = act_rsp_i.bytes[31:0];
            finish_data[3] = act_rsp_i.bytes[63:32];
          end
        end
      end

      default: begin
        state_d = P_IDLE;
      end
    endcase

    if (finish) begin
      state_d = P_IDLE;
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= P_IDLE;
      pass_q         <= PASS_PLACE;
      repair_q       <= 1'b0;
      unreadable_q   <= 1'b0;
      r2p_start_q    <= 1'b0;
      act_valid_q    <= 1'b0;
      act_wait_q     <= 1'b0;
      hcheck_valid_q <= 1'b0;
      hcheck_wait_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      pass_q      <= pass_d;
      repair_q    <= repair_d;
      r2p_start_q <= state_q == P_EXPAND && state_d == P_COUNT;
      if (state_q == P_IDLE && start_i) begin
        unreadable_q <= 1'b0;
      end else if (state_q == P_ROW_READ && act_done) begin
        unreadable_q <= act_rsp_i.uncorrectable;
      end

      if (act_issue) begin
        act_valid_q <= 1'b1;
      end else if (act_req_valid_o && act_req_ready_i) begin
        act_valid_q <= 1'b0;
        act_wait_q  <= 1'b1;
      end
      if (act_done) begin
        act_wait_q <= 1'b0;
      end

      if (hcheck_issue) begin
        hcheck_valid_q <= 1'b1;
      end else if (hcheck_valid_o && hcheck_ready_i) begin
        hcheck_valid_q <= 1'b0;
        hcheck_wait_q  <= 1'b1;
      end
      if (hcheck_done) begin
        hcheck_wait_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (state_q == P_ROW_READ && act_done) begin
      row_q      <= act_rsp_i.row;
      gen_q      <= act_rsp_i.row.copy[stage_epoch_i].gen;
      selector_q <= arg_selector;
    end
    if (state_q == P_DESC_READ && act_done) begin
      selector_q <= act_rsp_i.desc.selector;
    end

    if (state_q == P_COUNT && r2p_count_valid_i && pass_q == PASS_PLACE) begin
      count_q <= r2p_count_i;
    end

    if (state_q == P_PLACE && place_done_i) begin
      placed_q  <= place_placed_i;
      stashed_q <= place_stashed_i;
    end

    // the check pass reads a priority from the first of the policy's entries that it finds
    if (state_q == P_IDLE && start_i) begin
      found_q <= 1'b0;
    end
    if (state_q == P_WALK && walk_done_i) begin
      if (pass_q == PASS_CHECK) begin
        saved_prio_q <= walk_prio_valid_i ? walk_prio_i : arg_prio;
        found_q      <= walk_prio_valid_i;
      end
      restore_limit_q <= walk_failed_index_i + 1'b1;
    end

    if (act_issue) begin
      act_req_q <= act_next;
    end

    if (hcheck_issue) begin
      hcheck_sa_q <= hcheck_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign done_o             = finish;
  assign code_o             = finish_code;
  assign data_o             = finish_data;
  // The present count changes only where presence is known to change. A repair of an unreadable
  // row that finds no entries took a free id, and a held row counts until its COMMIT retires it.
  assign count_up_o         = opcode_i == OP_POLICY_ADD ||
                              (opcode_i == OP_POLICY_MODIFY && find_entries && !found_q);
  assign count_down_o       = opcode_i == OP_POLICY_DELETE && !repair_q && !other_held;
  assign policy_id_o        = policy_id;
  assign prio_o             = arg_prio;

  assign r2p_start_o        = r2p_start_q;
  assign r2p_selector_o     = selector_q;

  assign hcheck_valid_o     = hcheck_valid_q;
  assign hcheck_sa_o        = hcheck_sa_q;

  assign act_req_valid_o    = act_valid_q;
  assign act_req_o          = act_req_q;

  assign place_start_o      = place_start;
  assign walk_start_o       = walk_start;

  always_comb begin
    walk_mode_o        = WALK_CHECK;
    walk_limit_o       = count_q;
    walk_write_valid_o = opcode_i != OP_POLICY_DELETE;
    walk_write_prio_o  = opcode_i == OP_POLICY_DELETE ? '0 : arg_prio;
    unique case (pass_q)
      PASS_ROLLBACK: begin
        walk_mode_o  = WALK_CLEAR;
        walk_limit_o = placed_q;
      end
      PASS_WRITE: begin
        walk_mode_o  = WALK_EPOCH;
        walk_limit_o = ExpansionCountWidth'(MaxExpansion);
      end
      PASS_RESTORE: begin
        walk_mode_o        = WALK_RESTORE;
        walk_limit_o       = restore_limit_q;
        walk_write_valid_o = 1'b1;
        walk_write_prio_o  = saved_prio_q;
      end
      default: begin
        walk_limit_o = ExpansionCountWidth'(MaxExpansion);
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(StartKnown, start_i)
  `SME_ASSERT_KNOWN(StateKnown, state_q)
  `SME_ASSERT_KNOWN(HcheckReadyKnown, hcheck_ready_i)
  `SME_ASSERT_KNOWN(HcheckRspValidKnown, hcheck_rsp_valid_i)
  `SME_ASSERT(StartWhenIdle, start_i |-> state_q == P_IDLE)
  `SME_ASSERT(ExpanderReadyAtStart, r2p_start_o |-> r2p_ready_i)
  `SME_ASSERT(ActRequestHeld, act_req_valid_o && !act_req_ready_i |=> act_req_valid_o && $stable
                              (act_req_o))
  `SME_ASSERT(ActOneOutstanding, !(act_valid_q && act_wait_q))
  `SME_ASSERT(HcheckRequestHeld,
              hcheck_valid_o && !hcheck_ready_i |=> hcheck_valid_o && $stable(hcheck_sa_o))
  `SME_ASSERT(HcheckOneOutstanding, !(hcheck_valid_q && hcheck_wait_q))
  `SME_ASSERT(HcheckResponseExpected, hcheck_rsp_valid_i |-> hcheck_wait_q)
  `SME_ASSERT(HcheckCodeKnown, hcheck_rsp_valid_i |-> !$isunknown(hcheck_code_i))
  `SME_ASSERT(RepairOnlyForRowWrites,
              repair_q && state_q != P_IDLE |->
              opcode_i inside {OP_POLICY_DELETE, OP_POLICY_MODIFY, OP_SLOT_CLEAR})
  `SME_ASSERT(LostRowAbsent,
              state_q == P_ROW_READ && act_done && !act_rsp_i.uncorrectable && rsp_lost |->
              !act_rsp_i.row.copy[0].present && !act_rsp_i.row.copy[1].present)
  `SME_ASSERT(HcheckOnlyForStaging,
              hcheck_valid_o |-> opcode_i inside {OP_POLICY_ADD, OP_POLICY_MODIFY})

endmodule
