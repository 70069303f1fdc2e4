// fakeram simulation model

module szp_fakeram_model #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write the row from a plain always block. The random fill below also
  // writes the array, and always_ff allows only one writer.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Read row, undefined after a write or an idle cycle
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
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
