// Error log: table and address of the first occurrence of each uncorrectable word
//
// Reports are registered, compared against the logged entries and against each other, and placed
// in the next cycle from the registered match vectors. A new address takes the next free entry
// and owes one ECC_UNCORRECTABLE event, and a logged address only counts up. Entries fill in
// order and clear_i frees them all at once, except that an entry whose event is still owed keeps
// its table and address until the event is posted.
`include "sme_assert.svh"

module sme_ecc_log
  import sme_pkg::*;
#(
    parameter  int unsigned NumSources   = 2,
    parameter  int unsigned Entries      = 16,
    localparam int unsigned AddressWidth = 32,
    localparam int unsigned CountWidth   = 16,
    localparam int unsigned FullWidth    = 32,
    localparam int unsigned IndexWidth   = $clog2(Entries),
    localparam int unsigned LevelWidth   = $clog2(Entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // error reports, at most one per source and cycle
    input logic   [NumSources-1:0]                   report_valid_i,
    input table_e [NumSources-1:0]                   report_table_i,
    input logic   [NumSources-1:0][AddressWidth-1:0] report_address_i,

    // ECC_UNCORRECTABLE events, held until they go at the event merge
    output logic evt_valid_o,
    output evt_t evt_o,
    input  logic evt_turn_i,
    input  logic evt_contend_i,

    // register block
    input  logic                      clear_i,
    input  logic   [  IndexWidth-1:0] read_index_i,
    output logic                      read_valid_o,
    output table_e                    read_table_o,
    output logic   [AddressWidth-1:0] read_address_o,
    output logic   [  CountWidth-1:0] read_count_o,
    output logic   [  LevelWidth-1:0] level_o,
    output logic   [   FullWidth-1:0] full_count_o
);

  localparam int unsigned SourceCountWidth = $clog2(NumSources + 1);

  typedef struct packed {
    table_e                  table_id;
    logic [AddressWidth-1:0] address;
  } site_t;

  if (Entries < 2 || NumSources < 1) begin : g_param_check
    $error("sme_ecc_log: needs Entries >= 2 and NumSources >= 1");
  end

  // input register
  logic  [      NumSources-1:0]                       in_valid_q;
  site_t [      NumSources-1:0]                       in_site_q;

  // compare stage
  logic  [      NumSources-1:0][         Entries-1:0] entry_match;
  logic  [      NumSources-1:0][      NumSources-1:0] same_match;
  logic  [      NumSources-1:0][      NumSources-1:0] prior_match;
  logic  [      NumSources-1:0]                       cmp_valid_q;
  site_t [      NumSources-1:0]                       cmp_site_q;
  logic  [      NumSources-1:0][         Entries-1:0] cmp_entry_q;
  logic  [      NumSources-1:0][      NumSources-1:0] cmp_same_q;
  logic  [      NumSources-1:0][      NumSources-1:0] cmp_prior_q;

  // entries
  logic  [      LevelWidth-1:0]                       level_q;
  site_t [         Entries-1:0]                       site_q;
  logic  [         Entries-1:0][      CountWidth-1:0] count_q;
  logic  [         Entries-1:0]                       pending_q;
  logic  [       FullWidth-1:0]                       full_q;

  // placement
  logic  [      LevelWidth-1:0]                       base_level;
  logic  [         Entries-1:0]                       base_used;
  logic  [         Entries-1:0]                       held;
  logic  [      LevelWidth-1:0]                       ceiling;
  logic  [      NumSources-1:0]                       logged;
  logic  [      NumSources-1:0][         Entries-1:0] hit;
  logic  [      NumSources-1:0]                       first;
  logic  [      NumSources-1:0]                       allocated;
  logic  [      NumSources-1:0][      LevelWidth-1:0] slot;
  logic  [      NumSources-1:0][         Entries-1:0] repeat_hit;
  logic  [      NumSources-1:0][         Entries-1:0] placed;
  logic  [      NumSources-1:0]                       refused;
  logic  [      NumSources-1:0][         Entries-1:0] placed_q;
  logic  [      NumSources-1:0]                       logged_q;
  logic  [      LevelWidth-1:0]                       level_d;
  logic  [         Entries-1:0]                       fill;
  site_t [         Entries-1:0]                       fill_site;
  logic  [         Entries-1:0][SourceCountWidth-1:0] repeats;
  logic  [SourceCountWidth-1:0]                       refusals;

  // event
  logic  [         Entries-1:0]                       used;
  logic  [         Entries-1:0]                       emptied;
  logic  [      IndexWidth-1:0]                       evt_index;
  logic                                               evt_goes;
  logic  [         Entries-1:0]                       evt_done;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= report_valid_i;
    end
  end

  for (genvar source = 0; source < NumSources; source++) begin : g_input
    always_ff @(posedge clk_i) begin
      if (report_valid_i[source]) begin
        in_site_q[source] <= '{
            table_id: report_table_i[source],
            address: report_address_i[source]
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------

  // A clear in the same cycle empties the log before this cycle's reports go in.
  assign base_level = clear_i ? '0 : level_q;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_used
    assign base_used[entry] = LevelWidth'(entry) < base_level;
  end

  // Entries above the level that still owe an event were emptied by a clear. We place no report
  // at or above the lowest of them, because its event reads the table and address from there.
  assign held    = pending_q & ~base_used;
  assign ceiling = held == '0 ? LevelWidth'(Entries) : LevelWidth'(first_pending(held));

  // The reports being placed in this cycle are not in site_q yet, so a report that equals one of
  // them takes that report's entry through prior_match and placed_q in the next cycle.
  always_comb begin
    entry_match = '0;
    same_match  = '0;
    prior_match = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        entry_match[source][entry] = in_valid_q[source] && base_used[entry] &&
                                     site_q[entry] == in_site_q[source];
      end
      for (int unsigned other = 0; other < NumSources; other++) begin
        prior_match[source][other] = in_valid_q[source] && cmp_valid_q[other] &&
                                     cmp_site_q[other] == in_site_q[source];
        if (other < source) begin
          same_match[source][other] = in_valid_q[source] && in_valid_q[other] &&
                                      in_site_q[other] == in_site_q[source];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= '0;
      cmp_entry_q <= '0;
      cmp_same_q  <= '0;
      cmp_prior_q <= '0;
      placed_q    <= '0;
      logged_q    <= '0;
    end else begin
      cmp_valid_q <= in_valid_q;
      cmp_entry_q <= entry_match;
      cmp_same_q  <= same_match;
      cmp_prior_q <= prior_match;
      placed_q    <= placed;
      logged_q    <= logged;
    end
  end

  always_ff @(posedge clk_i) begin
    cmp_site_q <= in_site_q;
  end

  // ---------------------------------------------------------------------------
  // Place
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [LevelWidth-1:0] next_slot;
    logic                  seen;

    next_slot  = base_level;
    hit        = '0;
    first      = '0;
    allocated  = '0;
    slot       = '0;
    repeat_hit = '0;
    refused    = '0;

    for (int unsigned source = 0; source < NumSources; source++) begin
      // logged entries, and entries of the reports placed in the previous cycle
      seen = 1'b0;
      if (!clear_i) begin
        hit[source] = cmp_entry_q[source];
        seen        = cmp_entry_q[source] != '0;
        for (int unsigned other = 0; other < NumSources; other++) begin
          if (cmp_prior_q[source][other]) begin
            hit[source] = hit[source] | placed_q[other];
            seen        = seen | logged_q[other];
          end
        end
      end

      // first occurrence, a new entry or a refusal when the log is full
      first[source] = cmp_valid_q[source] && !seen && cmp_same_q[source] == '0;
      slot[source] = next_slot;
      allocated[source] = first[source] && next_slot < ceiling;
      refused[source] = first[source] && !allocated[source];
      if (first[source]) begin
        next_slot = next_slot + 1'b1;
      end

      // a repeat of an address that an earlier source of this cycle brought in
      repeat_hit[source] = hit[source];
      for (int unsigned other = 0; other < source; other++) begin
        if (cmp_same_q[source][other] && first[other]) begin
          if (allocated[other]) begin
            repeat_hit[source][IndexWidth'(slot[other])] = 1'b1;
          end else begin
            refused[source] = 1'b1;
          end
        end
      end
    end
  end

  // where each report went, for the reports that equal it in the next cycle
  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      placed[source] = repeat_hit[source];
      if (allocated[source]) begin
        placed[source][IndexWidth'(slot[source])] = 1'b1;
      end
      logged[source] = placed[source] != '0;
    end
  end

  always_comb begin
    level_d   = base_level;
    fill      = '0;
    fill_site = site_q;
    repeats   = '0;
    refusals  = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (allocated[source]) begin
        fill[IndexWidth'(slot[source])]      = 1'b1;
        fill_site[IndexWidth'(slot[source])] = cmp_site_q[source];
        level_d                              = level_d + 1'b1;
      end
      refusals = refusals + SourceCountWidth'(refused[source]);
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        repeats[entry] = repeats[entry] + SourceCountWidth'(repeat_hit[source][entry]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // events of emptied entries first, since new reports wait for those entries
  for (genvar entry = 0; entry < Entries; entry++) begin : g_level_used
    assign used[entry] = LevelWidth'(entry) < level_q;
  end

  assign emptied   = pending_q & ~used;
  assign evt_index = first_pending(emptied != '0 ? emptied : pending_q);
  // The event goes on its turn at the merge or in a cycle without a limit event (evt_contend_i),
  // whether the queue takes it or drops it. The merge decides the same from the same signals.
  assign evt_goes  = evt_valid_o && (evt_turn_i || !evt_contend_i);
  assign evt_done  = evt_goes ? Entries'(1) << evt_index : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q   <= '0;
      count_q   <= '0;
      pending_q <= '0;
      full_q    <= '0;
    end else begin
      level_q <= level_d;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (fill[entry]) begin
          count_q[entry]   <= CountWidth'(repeats[entry]);
          pending_q[entry] <= 1'b1;
        end else begin
          count_q[entry]   <= clear_i ? '0 : saturate_count(count_q[entry], repeats[entry]);
          pending_q[entry] <= pending_q[entry] && !evt_done[entry];
        end
      end
      full_q <= saturate_full(clear_i ? '0 : full_q, refusals);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (fill[entry]) begin
        site_q[entry] <= fill_site[entry];
      end
    end
  end

  function automatic logic [CountWidth-1:0] saturate_count(logic [CountWidth-1:0] count,
                                                           logic [SourceCountWidth-1:0] add);
    logic [CountWidth:0] sum;
    sum = (CountWidth + 1)'(count) + (CountWidth + 1)'(add);
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  function automatic logic [FullWidth-1:0] saturate_full(logic [FullWidth-1:0] count,
                                                         logic [SourceCountWidth-1:0] add);
    logic [FullWidth:0] sum;
    sum = (FullWidth + 1)'(count) + (FullWidth + 1)'(add);
    return sum[FullWidth] ? '1 : sum[FullWidth-1:0];
  endfunction

  function automatic logic [IndexWidth-1:0] first_pending(logic [Entries-1:0] flags);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int position = Entries - 1; position >= 0; position--) begin
      if (flags[position]) index = IndexWidth'(position);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Event and read port
  // ---------------------------------------------------------------------------

  always_comb begin
    evt_o         = '0;
    evt_o.kind    = EVENT_ECC_UNCORRECTABLE;
    evt_o.data[0] = 32'(site_q[evt_index].table_id);
    evt_o.data[1] = site_q[evt_index].address;
  end

  assign evt_valid_o    = pending_q != '0;

  assign read_valid_o   = LevelWidth'(read_index_i) < level_q;
  assign read_table_o   = read_valid_o ? site_q[read_index_i].table_id : TABLE_BANK;
  assign read_address_o = read_valid_o ? site_q[read_index_i].address : '0;
  assign read_count_o   = read_valid_o ? count_q[read_index_i] : '0;
  assign level_o        = level_q;
  assign full_count_o   = full_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SME_ASSERT_KNOWN(ReportValidKnown, report_valid_i)
  `SME_ASSERT_KNOWN(ControlKnown, {clear_i, evt_turn_i, evt_contend_i})
  `SME_ASSERT(LevelInRange, 32'(level_q) <= Entries)
  `SME_ASSERT(TurnOnlyWhenValid, evt_turn_i |-> evt_valid_o)
  `SME_ASSERT(EvtHeld, evt_valid_o && !evt_goes && !clear_i |=> evt_valid_o && $stable(evt_o))

  for (genvar source = 0; source < NumSources; source++) begin : g_check_input
    `SME_ASSERT(ReportKnown, in_valid_q[source] |-> !$isunknown(in_site_q[source]))
    `SME_ASSERT(PlacedOnce, $onehot0(placed[source]))
    `SME_ASSERT(PlacedOrRefused, cmp_valid_q[source] |-> logged[source] != refused[source])
  end

  `SME_ASSERT(NoFillOverPending, (fill & pending_q) == '0)
  `SME_ASSERT(LevelBelowHeld, 32'(level_d) <= 32'(ceiling))

  for (genvar entry = 0; entry < Entries; entry++) begin : g_check_entry
    `SME_ASSERT(PendingUntilPosted, pending_q[entry] && !evt_done[entry] |=> pending_q[entry])
    `SME_ASSERT(PendingSiteKept, pending_q[entry] && !evt_done[entry] |=> $stable(site_q[entry]))
  end

endmodule
