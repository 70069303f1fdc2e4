// One-port RAM on fakeram tiles

module szp_ram_1rw_macro #(
    parameter  int unsigned DEPTH      = 4096,
    parameter  int unsigned WIDTH      = 64,
    parameter  bit          READ_AHEAD = 1'b0,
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

  // Tiles driven by one register copy
  localparam int unsigned TILES_PER_COPY = 32;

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

  // Largest power of two not above a value, at least one
  function automatic int unsigned power_of_two_below(input int unsigned value);
    int unsigned result = 1;
    while (result * 2 <= value) result = result * 2;
    return result;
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

  // Banks per access copy and per data copy
  localparam int unsigned ACCESS_GROUP = power_of_two_below(TILES_PER_COPY / COLUMNS);
  localparam int unsigned ACCESS_SHIFT = $clog2(ACCESS_GROUP);
  localparam int unsigned ACCESS_COPIES = (BANKS + ACCESS_GROUP - 1) / ACCESS_GROUP;
  localparam int unsigned LOCAL_W = (ACCESS_SHIFT > 0) ? ACCESS_SHIFT : 1;
  localparam int unsigned DATA_GROUP = TILES_PER_COPY;
  localparam int unsigned DATA_COPIES = (BANKS + DATA_GROUP - 1) / DATA_GROUP;

  typedef struct packed {
    logic               select;
    logic               write;
    logic [LOCAL_W-1:0] bank;
    logic [ROW_W-1:0]   row;
  } access_t;

  logic                    write;
  logic                    access_enable;
  logic                    access_write;
  logic [      ADDR_W-1:0] access_addr;
  access_t                 access_copy      [ACCESS_COPIES];
  logic [    PADDED_W-1:0] data_copy        [  DATA_COPIES];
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

  // Take the access a cycle after the port when it is presented ahead. The tiles then
  // take it from register copies, one per group of banks, and the plain registers below
  // feed only the read bank select.
  if (READ_AHEAD) begin : g_ahead
    always_ff @(posedge clk) begin
      if (rst) begin
        access_enable <= 1'b0;
      end else begin
        access_enable <= en;
      end
      access_write <= write;
      access_addr  <= addr;
    end

    for (genvar g = 0; g < ACCESS_COPIES; g++) begin : g_access
      access_t next;

      always_comb begin
        next.select = en && (32'(bank) >> ACCESS_SHIFT) == g;
        next.write  = write;
        next.bank   = (ACCESS_SHIFT > 0) ? LOCAL_W'(bank) : '0;
        next.row    = row;
      end

      szp_ram_copy #(
          .WIDTH(2),
          .RESET(1'b1)
      ) u_control_copy (
          .clk(clk),
          .rst(rst),
          .d  ({next.select, next.write}),
          .q  ({access_copy[g].select, access_copy[g].write})
      );

      szp_ram_copy #(
          .WIDTH(LOCAL_W + ROW_W)
      ) u_copy (
          .clk(clk),
          .rst(rst),
          .d  ({next.bank, next.row}),
          .q  ({access_copy[g].bank, access_copy[g].row})
      );
    end

    for (genvar g = 0; g < DATA_COPIES; g++) begin : g_data
      szp_ram_copy #(
          .WIDTH(PADDED_W)
      ) u_copy (
          .clk(clk),
          .rst(rst),
          .d  (padded_wdata),
          .q  (data_copy[g])
      );
    end
  end else begin : g_direct
    assign access_enable = en;
    assign access_write  = we;
    assign access_addr   = addr;
    assign access_copy   = '{default: '0};
    assign data_copy     = '{default: '0};
  end

  // Decode the read bank
  always_comb begin
    logic [BANK_W+ROW_W-1:0] wide_access;
    wide_access = '0;
    wide_access[ADDR_W-1:0] = access_addr;
    for (int b = 0; b < BANKS; b++) begin
      read_select_next[b] = access_enable && !access_write
          && wide_access[BANK_W+ROW_W-1:ROW_W] == BANK_W'(b);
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
    localparam int unsigned ACCESS_COPY = b / ACCESS_GROUP;
    localparam int unsigned DATA_COPY = b / DATA_GROUP;

    logic select;
    logic tile_write;
    logic [ROW_W-1:0] tile_row;
    logic [PADDED_W-1:0] tile_wdata;

    if (READ_AHEAD) begin : g_copied
      assign select = access_copy[ACCESS_COPY].select
          && access_copy[ACCESS_COPY].bank == LOCAL_W'(b % ACCESS_GROUP);
      assign tile_write = access_copy[ACCESS_COPY].write;
      assign tile_row = access_copy[ACCESS_COPY].row;
      assign tile_wdata = data_copy[DATA_COPY];
    end else begin : g_port
      assign select = en && (bank == BANK_W'(b));
      assign tile_write = write;
      assign tile_row = row;
      assign tile_wdata = padded_wdata;
    end

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      logic [MACRO_WIDTH-1:0] column_wdata;
      logic [MACRO_WIDTH-1:0] column_rdata;
      assign column_wdata = tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign masked_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH] =
          column_rdata & {MACRO_WIDTH{read_staged[c][b]}};

      if (MACRO == 0) begin : g_2048x39
        fakeram7_2048x39 u_ram (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (tile_write),
            .addr_in(tile_row),
            .wd_in  (column_wdata),
            .rd_out (column_rdata)
        );
      end else if (MACRO == 1) begin : g_256x256
        fakeram7_256x256 u_ram (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (tile_write),
            .addr_in(tile_row),
            .wd_in  (column_wdata),
            .rd_out (column_rdata)
        );
      end else if (MACRO == 2) begin : g_256x32
        fakeram7_256x32 u_ram (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (tile_write),
            .addr_in(tile_row),
            .wd_in  (column_wdata),
            .rd_out (column_rdata)
        );
      end else begin : g_128x64
        fakeram7_128x64 u_ram (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (tile_write),
            .addr_in(tile_row),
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
