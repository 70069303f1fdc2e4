// fakeregfile simulation model

module szp_fakeregfile_model #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write the masked row from a plain always block. The random fill below also
  // writes the array, and always_ff allows only one writer.
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read row. With both clocks tied, a read of the row being written returns
  // the old row. Confirm that for any memory that replaces this stand-in.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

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

endmodule
