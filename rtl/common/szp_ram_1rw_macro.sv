// One-port RAM on fakeram tiles

module szp_ram_1rw_macro #(
    parameter  int unsigned DEPTH  = 4096,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Macro candidates, footprint with the 2 um placement halo in units of 0.001 um^2
  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned CANDIDATE_DEPTH[CANDIDATES] = '{2048, 256, 256, 128};
  localparam int unsigned CANDIDATE_WIDTH[CANDIDATES] = '{39, 256, 32, 64};
  localparam longint unsigned CANDIDATE_FOOTPRINT[CANDIDATES] = '{4150698, 3278000, 568560, 530432};

  // Pick the fewest banks, then the least footprint. Fewer banks keep the read
  // multiplexer after the macros shallow, because it sits in the consumer's cycle.
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    int unsigned best_banks = 0;
    longint unsigned best_footprint = 0;
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      int unsigned banks;
      int unsigned columns;
      longint unsigned footprint;
      banks = (DEPTH + CANDIDATE_DEPTH[index] - 1) / CANDIDATE_DEPTH[index];
      columns = (WIDTH + CANDIDATE_WIDTH[index] - 1) / CANDIDATE_WIDTH[index];
      footprint = 64'(banks) * 64'(columns) * CANDIDATE_FOOTPRINT[index];
      if (index == 0 || banks < best_banks || (banks == best_banks && footprint < best_footprint)) begin
        best = index;
        best_banks = banks;
        best_footprint = footprint;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam int unsigned MACRO_DEPTH = CANDIDATE_DEPTH[MACRO];
  localparam int unsigned MACRO_WIDTH = CANDIDATE_WIDTH[MACRO];
  localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int unsigned TREE_LEVELS = $clog2(BANKS);

  logic                    write;
  logic [BANK_W+ROW_W-1:0] wide_addr;
  logic [       ROW_W-1:0] row;
  logic [      BANK_W-1:0] bank;
  logic [    PADDED_W-1:0] padded_wdata;
  logic [       BANKS-1:0] read_select_next;
  logic [       BANKS-1:0] read_staged      [COLUMNS];
  logic [    PADDED_W-1:0] masked_rdata     [  BANKS];

  // Split address and pad data
  always_comb begin
    wide_addr = '0;
    wide_addr[ADDR_W-1:0] = addr;
    padded_wdata = '0;
    padded_wdata[WIDTH-1:0] = wdata;
  end

  assign row   = wide_addr[ROW_W-1:0];
  assign bank  = wide_addr[BANK_W+ROW_W-1:ROW_W];

  // Drop a write presented during reset, as the other views do
  assign write = we && !rst;

  // Decode the read bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      read_select_next[b] = en && !we && bank == BANK_W'(b);
    end
  end

  // Copy the read select, one copy per column
  for (genvar c = 0; c < COLUMNS; c++) begin : g_read_select
    szp_ram_copy #(
        .WIDTH(BANKS)
    ) u_copy (
        .clk(clk),
        .rst(rst),
        .d  (read_select_next),
        .q  (read_staged[c])
    );
  end

  // Tile banks and columns. The write is not staged, because a delayed write
  // would take the one port from the next cycle's read.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic select;
    assign select = en && (bank == BANK_W'(b));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      logic [MACRO_WIDTH-1:0] column_wdata;
      logic [MACRO_WIDTH-1:0] column_rdata;
      assign column_wdata = padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign masked_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH] =
          column_rdata & {MACRO_WIDTH{read_staged[c][b]}};

      if (MACRO == 0) begin : g_2048x39
        fakeram7_2048x39 u_ram (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (write),
            .addr_in(row),
            .wd_in  (column_wdata),
            .rd_out (column_rdata)
        );
      end else if (MACRO == 1) begin : g_256x256
        fakeram7_256x256 u_ram (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (write),
            .addr_in(row),
            .wd_in  (column_wdata),
            .rd_out (column_rdata)
        );
      end else if (MACRO == 2) begin : g_256x32
        fakeram7_256x32 u_ram (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (write),
            .addr_in(row),
            .wd_in  (column_wdata),
            .rd_out (column_rdata)
        );
      end else begin : g_128x64
        fakeram7_128x64 u_ram (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (write),
            .addr_in(row),
            .wd_in  (column_wdata),
            .rd_out (column_rdata)
        );
      end
    end
  end

  // OR the masked banks in a balanced tree, pairing neighbours at each level
  for (genvar l = 0; l <= TREE_LEVELS; l++) begin : g_level
    localparam int unsigned COUNT = (BANKS + (1 << l) - 1) >> l;
    localparam int unsigned BELOW = ((BANKS << 1) + (1 << l) - 1) >> l;

    logic [PADDED_W-1:0] nodes[COUNT];

    for (genvar n = 0; n < COUNT; n++) begin : g_node
      if (l == 0) begin : g_leaf
        assign nodes[n] = masked_rdata[n];
      end else if (2 * n + 1 < BELOW) begin : g_pair
        assign nodes[n] = g_level[l-1].nodes[2*n] | g_level[l-1].nodes[2*n+1];
      end else begin : g_single
        assign nodes[n] = g_level[l-1].nodes[2*n];
      end
    end
  end

  assign rdata = g_level[TREE_LEVELS].nodes[0][WIDTH-1:0];

  if (PADDED_W > WIDTH) begin : g_pad
    logic [PADDED_W-WIDTH-1:0] unused_pad[BANKS];
    for (genvar b = 0; b < BANKS; b++) begin : g_unused
      assign unused_pad[b] = masked_rdata[b][PADDED_W-1:WIDTH];
    end
  end

endmodule
