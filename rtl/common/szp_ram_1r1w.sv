// One-read one-write RAM

module szp_ram_1r1w #(
    parameter  int unsigned DEPTH      = 256,
    parameter  int unsigned WIDTH      = 32,
    // The read is presented a cycle ahead and reaches the array from registers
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

`ifdef SZP_SYNTH_MACROS
  // Tile a table from 128 rows up even when its flops would fit, because its read
  // multiplexer then costs more cells than a tile. The flow refuses larger flop arrays.
  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned FLOP_BITS = 4096;
  localparam bit USE_MACRO = DEPTH >= MACRO_ROWS || DEPTH * WIDTH > FLOP_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef SZP_SYNTH_MACROS
    szp_ram_1r1w_macro #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .READ_AHEAD(READ_AHEAD)
    ) u_macro (
        .clk    (clk),
        .rst    (rst),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
`endif
  end else begin : g_array
    // Only arrays marked as RAM are inferred as memories, because Yosys runs with
    // --no-implicit-memories to keep pipeline arrays as flops.
    (* ram_style = "block" *) logic [WIDTH-1:0] mem[DEPTH];

    // Write the row from a plain always block, dropping a write presented during
    // reset. The random fill below also writes the array, and always_ff allows
    // only one writer.
    always @(posedge clk) begin
      if (wr_en && !rst) begin
        mem[wr_addr] <= wr_data;
      end
    end

    logic              read_enable;
    logic [ADDR_W-1:0] read_addr;

    // Take a read presented ahead in the next cycle
    if (READ_AHEAD) begin : g_read_ahead
      always_ff @(posedge clk) begin
        if (rst) begin
          read_enable <= 1'b0;
        end else begin
          read_enable <= rd_en;
        end
        read_addr <= rd_addr;
      end
    end else begin : g_read_direct
      assign read_enable = rd_en;
      assign read_addr   = rd_addr;
    end

    // Read row, old data on a collision
    always_ff @(posedge clk) begin
      if (read_enable) begin
        rd_data <= mem[read_addr];
      end else begin
        rd_data <= 'x;
      end
    end

`ifndef SYNTHESIS
    // Randomize contents on request
    localparam int unsigned WORDS = (WIDTH + 31) / 32;

    initial begin
      if ($test$plusargs("szp_ram_random_init")) begin
        for (int row = 0; row < DEPTH; row++) begin
          logic [WORDS*32-1:0] bits;
          for (int word = 0; word < WORDS; word++) begin
            bits[word*32+:32] = $urandom();
          end
          mem[row] = WIDTH'(bits);
        end
      end
    end
`endif
  end

endmodule
