// Single-port RAM built as row groups, for tables of many tile rows
//
// Each group holds GroupRows tile rows and has its own registers. Requests reach the groups
// through a registered tree of WriteLatency levels, so reads and writes land in the order they
// were made. A read word is registered in its group and joined at the port, ReadLatency cycles
// after the request.
`include "sme_assert.svh"

module sme_ram_1rw_groups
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
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam bit Deep = prefer_deep(longint'(Width), longint'(Depth));
  localparam int unsigned TileWidth = Deep ? DeepTileWidth : WideTileWidth;
  localparam int unsigned TileDepth = Deep ? DeepTileDepth : WideTileDepth;
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned TileRows = ram_1rw_tile_rows(Width, Depth);
  localparam int unsigned Groups = ram_1rw_groups(Width, Depth, GroupRows);
  localparam int unsigned Levels = tree_levels(Groups);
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
  localparam bit ReadLatencyOk = ReadLatency == ram_1rw_read_latency(Width, Depth, GroupRows);
  localparam bit WriteLatencyOk = WriteLatency == Levels;
  localparam bit DepthOk = Depth >= 2 && (Depth & (Depth - 1)) == 0;

  if (!GroupRowsOk || !ReadLatencyOk || !WriteLatencyOk || !DepthOk || Width < 1)
  begin : g_param_check
    $error(
        "sme_ram_1rw_groups: Depth %0d in %0d groups needs ReadLatency %0d and WriteLatency %0d",
        Depth,
        Groups,
        ram_1rw_read_latency(
            Width, Depth, GroupRows
        ),
        Levels
    );
  end

  if (UseMacro) begin : g_macro
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned PaddedWidth = Columns * TileWidth;
    localparam int unsigned RowWidth = TileRows > 1 ? AddrWidth - TileAddrWidth : 1;

    logic [Groups-1:0]                  group_req;
    logic [Groups-1:0]                  group_we;
    logic [Groups-1:0][  AddrWidth-1:0] group_addr;
    logic [Groups-1:0][PaddedWidth-1:0] group_wdata;
    logic [Groups-1:0][PaddedWidth-1:0] group_rdata;
    logic [Groups-1:0]                  group_read;

    // -------------------------------------------------------------------------
    // Request tree
    // -------------------------------------------------------------------------

    if (Levels == 0) begin : g_no_tree
      assign group_req   = req_i;
      assign group_we    = we_i;
      assign group_addr  = addr_i;
      assign group_wdata = PaddedWidth'(wdata_i);
    end else begin : g_tree
      localparam int unsigned TreeNodes = tree_offset(Groups, Levels, Levels + 1);
      localparam int unsigned LastLevel = tree_offset(Groups, Levels, Levels);

      logic [TreeNodes-1:0]                  req_q;
      logic [TreeNodes-1:0]                  we_q;
      logic [TreeNodes-1:0][  AddrWidth-1:0] addr_q;
      logic [TreeNodes-1:0][PaddedWidth-1:0] data_q;
      logic [TreeNodes-1:0]                  req_in;
      logic [TreeNodes-1:0]                  we_in;
      logic [TreeNodes-1:0][  AddrWidth-1:0] addr_in;
      logic [TreeNodes-1:0][PaddedWidth-1:0] data_in;

      for (genvar level = 1; level <= Levels; level++) begin : g_level
        localparam int unsigned Nodes = tree_nodes(Groups, Levels, level);
        localparam int unsigned First = tree_offset(Groups, Levels, level);
        localparam int unsigned Parents = tree_offset(Groups, Levels, level - 1);

        for (genvar node = 0; node < Nodes; node++) begin : g_node
          if (level == 1) begin : g_port
            assign req_in[First+node]  = req_i;
            assign we_in[First+node]   = we_i;
            assign addr_in[First+node] = addr_i;
            assign data_in[First+node] = PaddedWidth'(wdata_i);
          end else begin : g_parent
            assign req_in[First+node]  = req_q[Parents+node/RamTreeFanout];
            assign we_in[First+node]   = we_q[Parents+node/RamTreeFanout];
            assign addr_in[First+node] = addr_q[Parents+node/RamTreeFanout];
            assign data_in[First+node] = data_q[Parents+node/RamTreeFanout];
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          req_q <= '0;
        end else begin
          req_q <= req_in;
        end
      end

      for (genvar node = 0; node < TreeNodes; node++) begin : g_data
        always_ff @(posedge clk_i) begin
          if (req_in[node]) begin
            we_q[node]   <= we_in[node];
            addr_q[node] <= addr_in[node];
          end
          if (req_in[node] && we_in[node]) begin
            data_q[node] <= data_in[node];
          end
        end
      end

      assign group_req   = req_q[LastLevel+:Groups];
      assign group_we    = we_q[LastLevel+:Groups];
      assign group_addr  = addr_q[LastLevel+:Groups];
      assign group_wdata = data_q[LastLevel+:Groups];
    end

    // -------------------------------------------------------------------------
    // Groups
    // -------------------------------------------------------------------------

    for (genvar group = 0; group < Groups; group++) begin : g_group
      localparam int unsigned FirstRow = group * GroupRows;
      localparam int unsigned RowsHere = TileRows - FirstRow < GroupRows ? TileRows - FirstRow :
                                                                          GroupRows;

      logic [       RowWidth-1:0]                  row;
      logic [       RowsHere-1:0][PaddedWidth-1:0] rdata_rows;
      logic [RowInGroupWidth-1:0]                  read_row_q;
      logic                                        hit;

      if (TileRows > 1) begin : g_rows
        assign row = group_addr[group][AddrWidth-1:TileAddrWidth];
      end else begin : g_one_row
        assign row = '0;
      end

      if (Groups > 1) begin : g_hit
        assign hit = group_req[group] &&
                     group_addr[group][AddrWidth-1-:GroupWidth] == GroupWidth'(group);
      end else begin : g_all
        assign hit = group_req[group];
      end

      assign group_read[group] = hit && !group_we[group];

      always_ff @(posedge clk_i) begin
        if (group_read[group]) begin
          read_row_q <= RowInGroupWidth'(row - RowWidth'(FirstRow));
        end
      end

      for (genvar tile_row = 0; tile_row < RowsHere; tile_row++) begin : g_row
        logic tile_ce;
        assign tile_ce = group_req[group] && row == RowWidth'(FirstRow + tile_row);

        for (genvar column = 0; column < Columns; column++) begin : g_col
          if (Deep) begin : g_deep
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_ce),
                .we_in  (group_we[group]),
                .addr_in(group_addr[group][TileAddrWidth-1:0]),
                .wd_in  (group_wdata[group][column*TileWidth+:TileWidth]),
                .rd_out (rdata_rows[tile_row][column*TileWidth+:TileWidth])
            );
          end else begin : g_wide
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_ce),
                .we_in  (group_we[group]),
                .addr_in(group_addr[group][TileAddrWidth-1:0]),
                .wd_in  (group_wdata[group][column*TileWidth+:TileWidth]),
                .rd_out (rdata_rows[tile_row][column*TileWidth+:TileWidth])
            );
          end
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

    if (Levels > 0) begin : g_join
      logic [Groups-1:0]                  group_read_q;
      logic [Groups-1:0]                  join_q;
      logic [Groups-1:0][PaddedWidth-1:0] group_data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          group_read_q <= '0;
          join_q       <= '0;
        end else begin
          group_read_q <= group_read;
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
      logic unused_read;
      assign unused_read  = ^group_read;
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

    logic                 land_req;
    logic                 land_we;
    logic [AddrWidth-1:0] land_addr;
    logic [    Width-1:0] land_data;

    if (Levels == 0) begin : g_no_delay
      assign land_req  = req_i;
      assign land_we   = we_i;
      assign land_addr = addr_i;
      assign land_data = wdata_i;
    end else begin : g_delay
      logic [Levels-1:0]                req_q;
      logic [Levels-1:0]                we_q;
      logic [Levels-1:0][AddrWidth-1:0] addr_q;
      logic [Levels-1:0][    Width-1:0] data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          req_q <= '0;
        end else begin
          req_q[0] <= req_i;
          for (int unsigned stage = 1; stage < Levels; stage++) begin
            req_q[stage] <= req_q[stage-1];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        we_q[0]   <= we_i;
        addr_q[0] <= addr_i;
        data_q[0] <= wdata_i;
        for (int unsigned stage = 1; stage < Levels; stage++) begin
          we_q[stage]   <= we_q[stage-1];
          addr_q[stage] <= addr_q[stage-1];
          data_q[stage] <= data_q[stage-1];
        end
      end

      assign land_req  = req_q[Levels-1];
      assign land_we   = we_q[Levels-1];
      assign land_addr = addr_q[Levels-1];
      assign land_data = data_q[Levels-1];
    end

    logic [Width-1:0] tile_q;

    always_ff @(posedge clk_i) begin
      if (land_req) begin
        if (land_we) begin
          mem_q[land_addr] <= land_data;
        end else begin
          tile_q <= mem_q[land_addr];
        end
      end
    end

    if (Levels > 0) begin : g_group_register
      logic             group_read_q;
      logic [Width-1:0] group_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          group_read_q <= 1'b0;
        end else begin
          group_read_q <= land_req && !land_we;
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

  `SME_ASSERT_KNOWN(ReqKnown, req_i)
  `SME_ASSERT(CtrlKnown, req_i |-> !$isunknown({we_i, addr_i}))
  `SME_ASSERT(AddrInRange, req_i |-> 32'(addr_i) < Depth)
  `SME_ASSERT(GroupRowsRule, GroupRowsOk)
  `SME_ASSERT(ReadLatencyRule, ReadLatencyOk)
  `SME_ASSERT(WriteLatencyRule, WriteLatencyOk)
  `SME_ASSERT(DepthRule, DepthOk)

endmodule
