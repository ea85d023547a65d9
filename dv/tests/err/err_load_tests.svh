// Errors under full lookup load while commands and commits run

static task automatic load_feed(input int unsigned channel);
  while (!load_feed_stop) begin
    if (!load_feed_pause && (channel == ChannelOut ? ob_driver.backlog() : ib_driver.backlog()) < 4) begin
      send_request(channel, random_lookup(channel));
    end else begin
      @(posedge clk);
    end
  end
endtask

// Staging commands and commits back to back. A batch that failed on an
// uncorrectable word is aborted instead of committed. An id added in the batch is not
// deleted in it, because the specification leaves the generation of such an id open.
static task automatic load_churn();
  cpl_t cpl;
  int unsigned id;
  bit added[int unsigned];
  while (!load_churn_stop) begin
    load_churn_idle = load_churn_pause;
    if (load_churn_pause) begin
      @(posedge clk);
      continue;
    end
    added.delete();
    for (int unsigned step = 0; step < 3; step++) begin
      id = random_below(load_ids);
      if (ref_model::ref_is_free(id)) begin
        err_command(OP_POLICY_ADD, policy_args(small_policy(id)), 1'b0, CODE_OK, "churn add", cpl);
        added[id] = 1'b1;
      end else if (ref_model::ref_is_staged(id) && !added.exists(id) && err_chance(40)) begin
        err_command(OP_POLICY_DELETE, err_id_args(id), 1'b0, CODE_OK, "churn delete", cpl);
      end else if (ref_model::ref_is_staged(id)) begin
        err_command(OP_POLICY_MODIFY, err_modify_args(id, random_below(64)), 1'b0, CODE_OK,
                    "churn modify", cpl);
      end
    end
    if (ref_model::ref_batch_failed()) err_command(OP_ABORT, '0, 1'b1, CODE_OK, "churn abort", cpl);
    else err_command(OP_COMMIT, '0, 1'b1, CODE_OK, "churn commit", cpl);
  end
  load_churn_idle = 1'b1;
endtask

// Stops the commands and lets every lookup finish, so that the error lands between
// operations and the model knows which ones saw it.
static task automatic load_quiet();
  load_churn_pause = 1'b1;
  wait (load_churn_idle);
  load_feed_pause = 1'b1;
  err_drain("before an injection");
  wait_idle();
endtask

static task automatic load_resume();
  load_feed_pause  = 1'b0;
  load_churn_pause = 1'b0;
  load_churn_idle  = 1'b0;
endtask

// A single flip in a random clean word of the banks, the stash or the action rows. A
// word that already holds an error is skipped, because a second flip would make it
// uncorrectable.
static task automatic load_single_flip();
  int unsigned bank;
  int unsigned row;
  int unsigned slot;
  for (int unsigned attempt = 0; attempt < 16; attempt++) begin
    bank = random_below(NumBanks);
    row  = random_below(BankRows);
    slot = random_below(StashSlots);
    case (random_below(3))
      0: begin
        slot = slot % BucketSlots;
        if (word_state(1024'(slot_word(bank, row, slot)), EntryWidth) == WordClean) begin
          inject_bank(bank, row, slot, 1'b0);
          return;
        end
      end
      1: begin
        if (word_state(1024'(stash_word(slot)), EntryWidth) == WordClean) begin
          inject_stash(slot, 1'b0);
          return;
        end
      end
      default: begin
        slot = random_below(load_ids);
        if (word_state(1024'(action_word(slot)), ActionDataWidth) == WordClean) begin
          inject_action(slot, 1'b0);
          return;
        end
      end
    endcase
  end
endtask

static task automatic test_load();
  err_place_t places[$];
  err_place_t bad[$];
  longint unsigned checked_before;
  int unsigned id;

  err_start();
  add_policies(0, 32);
  ob_driver.valid_percent = 100;
  ib_driver.valid_percent = 100;
  ob_sink.ready_percent = 90;
  ib_sink.ready_percent = 90;
  err_allow_table_full = 1'b1;

  fork
    load_feed(ChannelOut);
    load_feed(ChannelIn);
    load_churn();
    begin
      for (int unsigned round = 0; round < 6; round++) begin
        // single errors land at any time
        for (int unsigned flip = 0; flip < 40; flip++) begin
          repeat (20 + random_below(60)) @(posedge clk);
          load_single_flip();
        end

        // double errors land between operations
        load_quiet();
        if (round % 3 == 2) begin
          // clear the bad slots of earlier rounds, after re-adding nothing: their
          // policies lose those entries, which the model follows
          foreach (bad[k]) begin
            expect_command(OP_SLOT_CLEAR, clear_args(1'b0, bad[k].bank, bad[k].row, bad[k].slot),
                           CODE_OK, "clear under load");
          end
          bad.delete();
        end else begin
          id = ref_live_ids[random_below(ref_live_ids.size())];
          find_entries(id, places);
          for (int k = places.size() - 1; k >= 0; k--) if (places[k].stash) places.delete(k);
          if (places.size() != 0) begin
            places[0] = places[random_below(places.size())];
            inject_bank(places[0].bank, places[0].row, places[0].slot, 1'b1);
            ref_model::ref_poison_slot(places[0].bank, places[0].row, places[0].slot,
                            poison_content(places[0].entry));
            bad.push_back(places[0]);
            $display("cycle %0d: double error in %s, entry of policy %0d", cycle,
                     place_text(places[0]), id);
          end
        end
        load_resume();
        repeat (1500) @(posedge clk);
      end
      load_churn_stop = 1'b1;
      wait (load_churn_idle);
      load_feed_stop = 1'b1;
    end
  join
  err_drain("end of the load");
  $display("%0d ECC results under load", load_ecc_results);
  check(load_ecc_results != 0, "no lookup read a bad bucket under load");
  report_events();
endtask
