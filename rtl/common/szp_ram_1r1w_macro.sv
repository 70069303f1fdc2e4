// One-read one-write RAM on fakeregfile tiles

module szp_ram_1r1w_macro #(
    parameter  int unsigned DEPTH      = 4096,
    parameter  int unsigned WIDTH      = 64,
    parameter  bit          READ_AHEAD = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // The platform offers one-read one-write macros only up to 128 x 64, so the array is
  // tiled from them. A larger two-port stand-in would have no LEF or Liberty view behind it.

  // Macro candidates, footprint with the 2 um placement halo in units of 0.001 um^2
  localparam int unsigned CANDIDATES = 3;
  localparam int unsigned CANDIDATE_DEPTH[CANDIDATES] = '{128, 64, 32};
  localparam int unsigned CANDIDATE_WIDTH[CANDIDATES] = '{64, 64, 46};
  localparam longint unsigned CANDIDATE_FOOTPRINT[CANDIDATES] = '{464736, 395520, 209664};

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

  // Banks per write address copy and per write data copy
  localparam int unsigned ADDRESS_GROUP = power_of_two_below(TILES_PER_COPY / COLUMNS);
  localparam int unsigned ADDRESS_SHIFT = $clog2(ADDRESS_GROUP);
  localparam int unsigned ADDRESS_COPIES = (BANKS + ADDRESS_GROUP - 1) / ADDRESS_GROUP;
  localparam int unsigned LOCAL_W = (ADDRESS_SHIFT > 0) ? ADDRESS_SHIFT : 1;
  localparam int unsigned DATA_GROUP = TILES_PER_COPY;
  localparam int unsigned DATA_COPIES = (BANKS + DATA_GROUP - 1) / DATA_GROUP;
  localparam int unsigned TREE_LEVELS = $clog2(BANKS);

  typedef struct packed {
    logic [LOCAL_W-1:0] bank;
    logic [ROW_W-1:0]   row;
  } write_address_t;

  typedef struct packed {
    logic             forward;
    logic [BANKS-1:0] bank;
  } read_select_t;

  logic                              read_enable;
  logic           [      ADDR_W-1:0] read_addr;
  write_address_t                    read_copy          [ADDRESS_COPIES];
  logic                              read_enable_copy   [ADDRESS_COPIES];
  logic           [BANK_W+ROW_W-1:0] wide_rd_addr;
  logic           [BANK_W+ROW_W-1:0] wide_wr_addr;
  logic           [       ROW_W-1:0] read_row;
  logic           [       ROW_W-1:0] write_row;
  logic           [      BANK_W-1:0] read_bank;
  logic           [      BANK_W-1:0] write_bank;

  logic                              stage_valid;
  logic           [      ADDR_W-1:0] stage_addr;
  logic           [       WIDTH-1:0] stage_data;
  logic           [       WIDTH-1:0] forward_data;
  write_address_t                    write_staged       [ADDRESS_COPIES];
  logic                              write_enable_staged[ADDRESS_COPIES];
  logic           [       WIDTH-1:0] data_staged        [   DATA_COPIES];
  logic           [    PADDED_W-1:0] padded_data_staged [   DATA_COPIES];

  read_select_t                      read_select_next;
  read_select_t                      read_staged        [       COLUMNS];
  logic           [    PADDED_W-1:0] masked_rd_data     [         BANKS];
  logic           [       WIDTH-1:0] tile_rd_data;

  // Take the read a cycle after the port when it is presented ahead. The tiles then read
  // from register copies, one per group of banks as on the write side, and the plain
  // register below feeds only the bank select and the forward compare.
  if (READ_AHEAD) begin : g_read_ahead
    always_ff @(posedge clk) begin
      if (rst) begin
        read_enable <= 1'b0;
      end else begin
        read_enable <= rd_en;
      end
      read_addr <= rd_addr;
    end

    for (genvar g = 0; g < ADDRESS_COPIES; g++) begin : g_copy
      logic [BANK_W+ROW_W-1:0] wide_next;
      write_address_t          next;
      logic                    next_enable;

      always_comb begin
        wide_next = '0;
        wide_next[ADDR_W-1:0] = rd_addr;
        next_enable = rd_en && (32'(wide_next[BANK_W+ROW_W-1:ROW_W]) >> ADDRESS_SHIFT) == g;
        next.bank = (ADDRESS_SHIFT > 0) ? LOCAL_W'(wide_next[BANK_W+ROW_W-1:ROW_W]) : '0;
        next.row = wide_next[ROW_W-1:0];
      end

      szp_ram_copy #(
          .WIDTH(1),
          .RESET(1'b1)
      ) u_enable_copy (
          .clk(clk),
          .rst(rst),
          .d  (next_enable),
          .q  (read_enable_copy[g])
      );

      szp_ram_copy #(
          .WIDTH($bits(write_address_t))
      ) u_copy (
          .clk(clk),
          .rst(rst),
          .d  (next),
          .q  (read_copy[g])
      );
    end
  end else begin : g_read_direct
    assign read_enable = rd_en;
    assign read_addr = rd_addr;
    assign read_copy = '{default: '0};
    assign read_enable_copy = '{default: 1'b0};
  end

  // Split addresses
  always_comb begin
    wide_rd_addr = '0;
    wide_rd_addr[ADDR_W-1:0] = read_addr;
    wide_wr_addr = '0;
    wide_wr_addr[ADDR_W-1:0] = wr_addr;
  end

  assign read_row   = wide_rd_addr[ROW_W-1:0];
  assign write_row  = wide_wr_addr[ROW_W-1:0];
  assign read_bank  = wide_rd_addr[BANK_W+ROW_W-1:ROW_W];
  assign write_bank = wide_wr_addr[BANK_W+ROW_W-1:ROW_W];

  // Stage the write for forwarding, dropping a write presented during reset
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    stage_addr   <= wr_addr;
    stage_data   <= wr_data;
    forward_data <= stage_data;
  end

  // Copy the write address, one copy per group of banks
  for (genvar g = 0; g < ADDRESS_COPIES; g++) begin : g_write_address
    write_address_t next;
    logic           next_enable;

    always_comb begin
      next_enable = wr_en && (32'(write_bank) >> ADDRESS_SHIFT) == g;
      next.bank   = (ADDRESS_SHIFT > 0) ? LOCAL_W'(write_bank) : '0;
      next.row    = write_row;
    end

    szp_ram_copy #(
        .WIDTH(1),
        .RESET(1'b1)
    ) u_enable_copy (
        .clk(clk),
        .rst(rst),
        .d  (next_enable),
        .q  (write_enable_staged[g])
    );

    szp_ram_copy #(
        .WIDTH($bits(write_address_t))
    ) u_copy (
        .clk(clk),
        .rst(rst),
        .d  (next),
        .q  (write_staged[g])
    );
  end

  // Copy the write data, one copy per group of banks
  for (genvar g = 0; g < DATA_COPIES; g++) begin : g_write_data
    szp_ram_copy #(
        .WIDTH(WIDTH)
    ) u_copy (
        .clk(clk),
        .rst(rst),
        .d  (wr_data),
        .q  (data_staged[g])
    );

    always_comb begin
      padded_data_staged[g] = '0;
      padded_data_staged[g][WIDTH-1:0] = data_staged[g];
    end
  end

  // Decode the read bank and the forward hit
  always_comb begin
    read_select_next.forward = read_enable && stage_valid && read_addr == stage_addr;
    for (int b = 0; b < BANKS; b++) begin
      read_select_next.bank[b] = read_enable && read_bank == BANK_W'(b);
    end
  end

  // Copy the read select, one copy per column
  for (genvar c = 0; c < COLUMNS; c++) begin : g_read_select
    szp_ram_copy #(
        .WIDTH($bits(read_select_t))
    ) u_copy (
        .clk(clk),
        .rst(rst),
        .d  (read_select_next),
        .q  (read_staged[c])
    );
  end

  // Tile banks and columns. The write lands one cycle after the port sees it, and
  // a read of the row being written returns the old row, so the staged row is
  // forwarded to a read of its address.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int unsigned ADDRESS_COPY = b / ADDRESS_GROUP;
    localparam int unsigned DATA_COPY = b / DATA_GROUP;

    logic write_select;
    logic read_select;
    logic [ROW_W-1:0] tile_read_row;
    assign write_select = write_enable_staged[ADDRESS_COPY] &&
        write_staged[ADDRESS_COPY].bank == LOCAL_W'(b % ADDRESS_GROUP);
    assign read_select = READ_AHEAD ? read_enable_copy[ADDRESS_COPY] &&
        read_copy[ADDRESS_COPY].bank == LOCAL_W'(b % ADDRESS_GROUP) : read_select_next.bank[b];
    assign tile_read_row = READ_AHEAD ? read_copy[ADDRESS_COPY].row : read_row;

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      logic [MACRO_WIDTH-1:0] column_wr_data;
      logic [MACRO_WIDTH-1:0] column_rd_data;
      assign column_wr_data = padded_data_staged[DATA_COPY][c*MACRO_WIDTH+:MACRO_WIDTH];
      assign masked_rd_data[b][c*MACRO_WIDTH+:MACRO_WIDTH] =
          column_rd_data & {MACRO_WIDTH{read_staged[c].bank[b]}};

      if (MACRO == 0) begin : g_128x64
        fakeregfile_128x64 u_ram (
            .rclk     (clk),
            .ren_in   (read_select),
            .raddr_in (tile_read_row),
            .rdata_out(column_rd_data),
            .wclk     (clk),
            .wen_in   (write_select),
            .waddr_in (write_staged[ADDRESS_COPY].row),
            .wdata_in (column_wr_data),
            .wmask_in ('1)
        );
      end else if (MACRO == 1) begin : g_64x64
        fakeregfile_64x64 u_ram (
            .rclk     (clk),
            .ren_in   (read_select),
            .raddr_in (tile_read_row),
            .rdata_out(column_rd_data),
            .wclk     (clk),
            .wen_in   (write_select),
            .waddr_in (write_staged[ADDRESS_COPY].row),
            .wdata_in (column_wr_data),
            .wmask_in ('1)
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_ram (
            .rclk     (clk),
            .ren_in   (read_select),
            .raddr_in (tile_read_row),
            .rdata_out(column_rd_data),
            .wclk     (clk),
            .wen_in   (write_select),
            .waddr_in (write_staged[ADDRESS_COPY].row),
            .wdata_in (column_wr_data),
            .wmask_in ('1)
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
        assign nodes[n] = masked_rd_data[n];
      end else if (2 * n + 1 < BELOW) begin : g_pair
        assign nodes[n] = g_level[l-1].nodes[2*n] | g_level[l-1].nodes[2*n+1];
      end else begin : g_single
        assign nodes[n] = g_level[l-1].nodes[2*n];
      end
    end
  end

  assign tile_rd_data = g_level[TREE_LEVELS].nodes[0][WIDTH-1:0];

  // Select the forwarded row, column by column
  for (genvar c = 0; c < COLUMNS; c++) begin : g_output
    localparam int unsigned LOW = c * MACRO_WIDTH;
    localparam int unsigned HIGH = ((c + 1) * MACRO_WIDTH < WIDTH) ? (c + 1) * MACRO_WIDTH - 1 : WIDTH - 1;
    assign rd_data[HIGH:LOW] = read_staged[c].forward ? forward_data[HIGH:LOW] : tile_rd_data[HIGH:LOW];
  end

  if (PADDED_W > WIDTH) begin : g_pad
    logic [PADDED_W-WIDTH-1:0] unused_pad[BANKS];
    for (genvar b = 0; b < BANKS; b++) begin : g_unused
      assign unused_pad[b] = masked_rd_data[b][PADDED_W-1:WIDTH];
    end
  end

endmodule
