// One-read one-write RAM on fakeregfile tiles

module szp_ram_1r1w_macro #(
    parameter  int unsigned DEPTH  = 4096,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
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

  logic [BANK_W+ROW_W-1:0] wide_rd_addr;
  logic [BANK_W+ROW_W-1:0] wide_wr_addr;
  logic [       ROW_W-1:0] read_row;
  logic [       ROW_W-1:0] write_row;
  logic [      BANK_W-1:0] read_bank;
  logic [      BANK_W-1:0] write_bank;
  logic [      BANK_W-1:0] data_bank;
  logic [    PADDED_W-1:0] padded_wr_data;
  logic [    PADDED_W-1:0] bank_rd_data     [BANKS];
  logic [    PADDED_W-1:0] selected_rd_data;

  // Split addresses and pad data
  always_comb begin
    wide_rd_addr = '0;
    wide_rd_addr[ADDR_W-1:0] = rd_addr;
    wide_wr_addr = '0;
    wide_wr_addr[ADDR_W-1:0] = wr_addr;
    padded_wr_data = '0;
    padded_wr_data[WIDTH-1:0] = wr_data;
  end

  assign read_row   = wide_rd_addr[ROW_W-1:0];
  assign write_row  = wide_wr_addr[ROW_W-1:0];
  assign read_bank  = wide_rd_addr[BANK_W+ROW_W-1:ROW_W];
  assign write_bank = wide_wr_addr[BANK_W+ROW_W-1:ROW_W];

  // Tile banks and columns. Both macro clocks take the one clock, and a read
  // of the row being written returns the old row, as the wrapper promises.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic read_select;
    logic write_select;
    assign read_select  = rd_en && (read_bank == BANK_W'(b));
    assign write_select = wr_en && (write_bank == BANK_W'(b));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      logic [MACRO_WIDTH-1:0] column_wr_data;
      logic [MACRO_WIDTH-1:0] column_rd_data;
      assign column_wr_data = padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign bank_rd_data[b][c*MACRO_WIDTH+:MACRO_WIDTH] = column_rd_data;

      if (MACRO == 0) begin : g_128x64
        fakeregfile_128x64 u_ram (
            .rclk     (clk),
            .ren_in   (read_select),
            .raddr_in (read_row),
            .rdata_out(column_rd_data),
            .wclk     (clk),
            .wen_in   (write_select),
            .waddr_in (write_row),
            .wdata_in (column_wr_data),
            .wmask_in ('1)
        );
      end else if (MACRO == 1) begin : g_64x64
        fakeregfile_64x64 u_ram (
            .rclk     (clk),
            .ren_in   (read_select),
            .raddr_in (read_row),
            .rdata_out(column_rd_data),
            .wclk     (clk),
            .wen_in   (write_select),
            .waddr_in (write_row),
            .wdata_in (column_wr_data),
            .wmask_in ('1)
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_ram (
            .rclk     (clk),
            .ren_in   (read_select),
            .raddr_in (read_row),
            .rdata_out(column_rd_data),
            .wclk     (clk),
            .wen_in   (write_select),
            .waddr_in (write_row),
            .wdata_in (column_wr_data),
            .wmask_in ('1)
        );
      end
    end
  end

  // Select bank output
  always_ff @(posedge clk) begin
    if (rd_en) begin
      data_bank <= read_bank;
    end
  end

  assign selected_rd_data = bank_rd_data[data_bank];
  assign rd_data = selected_rd_data[WIDTH-1:0];

  if (PADDED_W > WIDTH) begin : g_pad
    logic [PADDED_W-WIDTH-1:0] unused_pad;
    assign unused_pad = selected_rd_data[PADDED_W-1:WIDTH];
  end

endmodule
