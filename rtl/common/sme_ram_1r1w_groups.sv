// Two-port RAM built as row groups, for tables of many tile rows
//
// Each group holds GroupRows tile rows and has its own registers. A write reaches the groups
// through a registered tree and lands WriteLatency cycles late. A read is taken into per-group
// copies of the address, read from the tiles and registered per group, and the group registers
// are joined by one mux at the read port, so the word is there ReadLatency (3) cycles after the
// read. A read of a row whose write has not landed returns the old word.
`include "sme_assert.svh"

module sme_ram_1r1w_groups
  import sme_ram_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    parameter int unsigned GroupRows = 4,
    parameter int unsigned ReadLatency = 1,
    parameter int unsigned WriteLatency = 0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned TileAddrWidth = $clog2(RegfileTileDepth);
  localparam int unsigned TileRows = ram_1r1w_tile_rows(Depth);
  localparam int unsigned Groups = ram_1r1w_groups(Depth, GroupRows);
  localparam int unsigned GroupedReadLatency = 1 + GroupReadExtra;
  localparam int unsigned GroupWidth = Groups > 1 ? $clog2(Groups) : 1;
  localparam int unsigned RowInGroupWidth = GroupRows > 1 ? $clog2(GroupRows) : 1;

`ifdef SME_ASAP7_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = Width * Depth > MaxFlopBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // Parameter rules. Both builds take the latencies from the tile geometry, so a test of the
  // array model sees the timing of the macros.
  localparam bit GroupRowsOk = GroupRows >= 1 && GroupRows <= MaxGroupRows &&
                               (GroupRows & (GroupRows - 1)) == 0;
  localparam bit ReadLatencyOk = ReadLatency == GroupedReadLatency ||
                                 ReadLatency == 1 && Groups == 1;
  localparam bit WriteLatencyOk = WriteLatency == tree_levels(Groups);
  localparam bit DepthOk = Depth >= 2 && (Depth & (Depth - 1)) == 0;

  if (!GroupRowsOk || !ReadLatencyOk || !WriteLatencyOk || !DepthOk || Width < 1)
  begin : g_param_check
    $error(
        "sme_ram_1r1w_groups: Depth %0d in %0d groups needs ReadLatency %0d and WriteLatency %0d",
        Depth,
        Groups,
        GroupedReadLatency,
        tree_levels(
            Groups
        )
    );
  end

  // read address stage of the grouped read, none for a flat one
  localparam int unsigned AddressStages = ReadLatency == GroupedReadLatency ? 1 : 0;

  if (UseMacro) begin : g_macro
    localparam int unsigned Columns = (Width + RegfileTileWidth - 1) / RegfileTileWidth;
    localparam int unsigned PaddedWidth = Columns * RegfileTileWidth;
    localparam int unsigned RowWidth = TileRows > 1 ? AddrWidth - TileAddrWidth : 1;

    // -------------------------------------------------------------------------
    // Write tree
    // -------------------------------------------------------------------------

    // Level 0 is the port. Node n of a level feeds nodes Fanout*n to Fanout*n+Fanout-1 of the
    // next, and the last level holds one register per group.
    localparam int unsigned Levels = WriteLatency;

    logic [Groups-1:0]                  group_we;
    logic [Groups-1:0][  AddrWidth-1:0] group_waddr;
    logic [Groups-1:0][PaddedWidth-1:0] group_wdata;

    if (Levels == 0) begin : g_no_tree
      assign group_we    = we_i;
      assign group_waddr = waddr_i;
      assign group_wdata = PaddedWidth'(wdata_i);
    end else begin : g_tree
      localparam int unsigned TreeNodes = tree_offset(Groups, Levels, Levels + 1);
      localparam int unsigned LastLevel = tree_offset(Groups, Levels, Levels);

      logic [TreeNodes-1:0]                  we_q;
      logic [TreeNodes-1:0][  AddrWidth-1:0] addr_q;
      logic [TreeNodes-1:0][PaddedWidth-1:0] data_q;
      logic [TreeNodes-1:0]                  we_in;
      logic [TreeNodes-1:0][  AddrWidth-1:0] addr_in;
      logic [TreeNodes-1:0][PaddedWidth-1:0] data_in;

      for (genvar level = 1; level <= Levels; level++) begin : g_level
        localparam int unsigned Nodes = tree_nodes(Groups, Levels, level);
        localparam int unsigned First = tree_offset(Groups, Levels, level);
        localparam int unsigned Parents = tree_offset(Groups, Levels, level - 1);

        for (genvar node = 0; node < Nodes; node++) begin : g_node
          if (level == 1) begin : g_port
            assign we_in[First+node]   = we_i;
            assign addr_in[First+node] = waddr_i;
            assign data_in[First+node] = PaddedWidth'(wdata_i);
          end else begin : g_parent
            assign we_in[First+node]   = we_q[Parents+node/RamTreeFanout];
            assign addr_in[First+node] = addr_q[Parents+node/RamTreeFanout];
            assign data_in[First+node] = data_q[Parents+node/RamTreeFanout];
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          we_q <= '0;
        end else begin
          we_q <= we_in;
        end
      end

      for (genvar node = 0; node < TreeNodes; node++) begin : g_data
        always_ff @(posedge clk_i) begin
          if (we_in[node]) begin
            addr_q[node] <= addr_in[node];
            data_q[node] <= data_in[node];
          end
        end
      end

      assign group_we    = we_q[LastLevel+:Groups];
      assign group_waddr = addr_q[LastLevel+:Groups];
      assign group_wdata = data_q[LastLevel+:Groups];
    end

    // -------------------------------------------------------------------------
    // Read address copies
    // -------------------------------------------------------------------------

    logic [Groups-1:0]                  re_group;
    logic [Groups-1:0][  AddrWidth-1:0] raddr_group;
    logic [Groups-1:0][PaddedWidth-1:0] group_rdata;
    logic [Groups-1:0]                  group_hit;

    if (AddressStages == 1) begin : g_read_copies
      logic [Groups-1:0]                re_q;
      logic [Groups-1:0][AddrWidth-1:0] raddr_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          re_q <= '0;
        end else begin
          re_q <= {Groups{re_i}};
        end
      end

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          raddr_q <= {Groups{raddr_i}};
        end
      end

      assign re_group    = re_q;
      assign raddr_group = raddr_q;
    end else begin : g_read_direct
      assign re_group    = re_i;
      assign raddr_group = raddr_i;
    end

    // -------------------------------------------------------------------------
    // Groups
    // -------------------------------------------------------------------------

    for (genvar group = 0; group < Groups; group++) begin : g_group
      localparam int unsigned FirstRow = group * GroupRows;
      localparam int unsigned RowsHere = TileRows - FirstRow < GroupRows ? TileRows - FirstRow :
                                                                          GroupRows;

      logic [       RowWidth-1:0]                  read_row;
      logic [       RowWidth-1:0]                  write_row;
      logic [       RowsHere-1:0][PaddedWidth-1:0] rdata_rows;
      logic [RowInGroupWidth-1:0]                  read_row_q;
      logic                                        hit;

      if (TileRows > 1) begin : g_rows
        assign read_row  = raddr_group[group][AddrWidth-1:TileAddrWidth];
        assign write_row = group_waddr[group][AddrWidth-1:TileAddrWidth];
      end else begin : g_one_row
        assign read_row  = '0;
        assign write_row = '0;
      end

      if (Groups > 1) begin : g_hit
        assign hit = re_group[group] &&
                     raddr_group[group][AddrWidth-1-:GroupWidth] == GroupWidth'(group);
      end else begin : g_all
        assign hit = re_group[group];
      end
      assign group_hit[group] = hit;

      always_ff @(posedge clk_i) begin
        if (re_group[group]) begin
          read_row_q <= RowInGroupWidth'(read_row - RowWidth'(FirstRow));
        end
      end

      for (genvar row = 0; row < RowsHere; row++) begin : g_row
        logic tile_ren;
        logic tile_wen;
        assign tile_ren = re_group[group] && read_row == RowWidth'(FirstRow + row);
        assign tile_wen = group_we[group] && write_row == RowWidth'(FirstRow + row);

        for (genvar column = 0; column < Columns; column++) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (tile_ren),
              .raddr_in (raddr_group[group][TileAddrWidth-1:0]),
              .rdata_out(rdata_rows[row][column*RegfileTileWidth+:RegfileTileWidth]),
              .wen_in   (tile_wen),
              .waddr_in (group_waddr[group][TileAddrWidth-1:0]),
              .wdata_in (group_wdata[group][column*RegfileTileWidth+:RegfileTileWidth]),
              .wmask_in ('1)
          );
        end
      end

      if (RowsHere > 1) begin : g_mux
        assign group_rdata[group] = rdata_rows[read_row_q];
      end else begin : g_single
        logic unused_row;
        assign unused_row = ^read_row_q;
        assign group_rdata[group] = rdata_rows[0];
      end
    end

    // -------------------------------------------------------------------------
    // Group registers and join
    // -------------------------------------------------------------------------

    logic [PaddedWidth-1:0] rdata_padded;

    if (AddressStages == 1) begin : g_join
      logic [Groups-1:0]                  group_read_q;
      logic [Groups-1:0]                  join_q;
      logic [Groups-1:0][PaddedWidth-1:0] group_data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          group_read_q <= '0;
          join_q       <= '0;
        end else begin
          group_read_q <= group_hit;
          if (|group_read_q) begin
            join_q <= group_read_q;
          end
        end
      end

      for (genvar group = 0; group < Groups; group++) begin : g_data
        always_ff @(posedge clk_i) begin
          if (group_read_q[group]) begin
            group_data_q[group] <= group_rdata[group];
          end
        end
      end

      // one-hot join
      always_comb begin
        rdata_padded = '0;
        for (int unsigned group = 0; group < Groups; group++) begin
          rdata_padded = rdata_padded | ({PaddedWidth{join_q[group]}} & group_data_q[group]);
        end
      end
    end else begin : g_flat
      logic unused_hit;
      assign unused_hit   = ^group_hit;
      assign rdata_padded = group_rdata[0];
    end

    assign rdata_o = rdata_padded[Width-1:0];

    if (PaddedWidth > Width) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_padded[PaddedWidth-1:Width];
    end
  end else begin : g_array
    // the model keeps the macro build's timing, stage for stage
    logic [    Width-1:0] mem_q     [Depth];

    // write delay line
    logic                 land_we;
    logic [AddrWidth-1:0] land_addr;
    logic [    Width-1:0] land_data;

    if (WriteLatency == 0) begin : g_no_delay
      assign land_we   = we_i;
      assign land_addr = waddr_i;
      assign land_data = wdata_i;
    end else begin : g_delay
      logic [WriteLatency-1:0]                we_q;
      logic [WriteLatency-1:0][AddrWidth-1:0] addr_q;
      logic [WriteLatency-1:0][    Width-1:0] data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          we_q <= '0;
        end else begin
          we_q[0] <= we_i;
          for (int unsigned stage = 1; stage < WriteLatency; stage++) begin
            we_q[stage] <= we_q[stage-1];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        addr_q[0] <= waddr_i;
        data_q[0] <= wdata_i;
        for (int unsigned stage = 1; stage < WriteLatency; stage++) begin
          addr_q[stage] <= addr_q[stage-1];
          data_q[stage] <= data_q[stage-1];
        end
      end

      assign land_we   = we_q[WriteLatency-1];
      assign land_addr = addr_q[WriteLatency-1];
      assign land_data = data_q[WriteLatency-1];
    end

    // read address stage
    logic                 read_en;
    logic [AddrWidth-1:0] read_addr;

    if (AddressStages == 1) begin : g_address
      logic                 re_q;
      logic [AddrWidth-1:0] raddr_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          re_q <= 1'b0;
        end else begin
          re_q <= re_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          raddr_q <= raddr_i;
        end
      end

      assign read_en   = re_q;
      assign read_addr = raddr_q;
    end else begin : g_direct
      assign read_en   = re_i;
      assign read_addr = raddr_i;
    end

    // A read of the row landing in the same cycle returns the old word, as in the macro.
    logic [Width-1:0] tile_q;

    always_ff @(posedge clk_i) begin
      if (land_we) begin
        mem_q[land_addr] <= land_data;
      end
      if (read_en) begin
        tile_q <= mem_q[read_addr];
      end
    end

    if (AddressStages == 1) begin : g_group_register
      logic             group_read_q;
      logic [Width-1:0] group_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          group_read_q <= 1'b0;
        end else begin
          group_read_q <= read_en;
        end
      end

      always_ff @(posedge clk_i) begin
        if (group_read_q) begin
          group_q <= tile_q;
        end
      end

      assign rdata_o = group_q;
    end else begin : g_tile_out
      assign rdata_o = tile_q;
    end
  end

  `SME_ASSERT(EnablesKnown, !$isunknown({re_i, we_i}))
  `SME_ASSERT(ReadAddrKnown, re_i |-> !$isunknown(raddr_i))
  `SME_ASSERT(WriteAddrKnown, we_i |-> !$isunknown(waddr_i))
  `SME_ASSERT(ReadAddrInRange, re_i |-> 32'(raddr_i) < Depth)
  `SME_ASSERT(WriteAddrInRange, we_i |-> 32'(waddr_i) < Depth)
  `SME_ASSERT(GroupRowsRule, GroupRowsOk)
  `SME_ASSERT(ReadLatencyRule, ReadLatencyOk)
  `SME_ASSERT(WriteLatencyRule, WriteLatencyOk)
  `SME_ASSERT(DepthRule, DepthOk)

endmodule
