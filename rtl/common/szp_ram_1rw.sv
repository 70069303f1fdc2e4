// One-port RAM

module szp_ram_1rw #(
    parameter  int unsigned DEPTH      = 256,
    parameter  int unsigned WIDTH      = 32,
    // The access is presented a cycle ahead and reaches the array from registers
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
    szp_ram_1rw_macro #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .READ_AHEAD(READ_AHEAD)
    ) u_macro (
        .clk  (clk),
        .rst  (rst),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_array
    // Only arrays marked as RAM are inferred as memories, because Yosys runs with
    // --no-implicit-memories to keep pipeline arrays as flops.
    (* ram_style = "block" *) logic [WIDTH-1:0] mem[DEPTH];

    logic              access_enable;
    logic              access_write;
    logic [ADDR_W-1:0] access_addr;
    logic [ WIDTH-1:0] access_data;

    // Take an access presented ahead in the next cycle, dropping a write presented during reset
    if (READ_AHEAD) begin : g_read_ahead
      always_ff @(posedge clk) begin
        if (rst) begin
          access_enable <= 1'b0;
        end else begin
          access_enable <= en;
        end
        access_write <= we && !rst;
        access_addr  <= addr;
        access_data  <= wdata;
      end
    end else begin : g_read_direct
      assign access_enable = en;
      assign access_write  = we;
      assign access_addr   = addr;
      assign access_data   = wdata;
    end

    // Write the row from a plain always block, dropping a write presented during
    // reset. The random fill below also writes the array, and always_ff allows
    // only one writer.
    always @(posedge clk) begin
      if (access_enable && access_write && (READ_AHEAD || !rst)) begin
        mem[access_addr] <= access_data;
      end
    end

    // Read row, undefined after a write
    always_ff @(posedge clk) begin
      if (access_enable && !access_write) begin
        rdata <= mem[access_addr];
      end else begin
        rdata <= 'x;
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
