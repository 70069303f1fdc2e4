// RAM wrapper bench

module szp_ram_bench #(
    // 0 for 1RW, 1 for 1R1W, 2 for 2R1W
    parameter int unsigned KIND        = 1,
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned WIDTH       = 32,
    // Expected macro shape in the macro view, 0 for flops
    parameter int unsigned MACRO_DEPTH = 0,
    parameter int unsigned MACRO_WIDTH = 0,
    parameter int unsigned CYCLES      = 60000,
    parameter int unsigned SEED_OFFSET = 0
) (
    input  logic        clk,
    output bit          done,
    output int unsigned errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam string NAME = (KIND == 0) ? "1rw" : (KIND == 1) ? "1r1w" : "2r1w";
  localparam int unsigned WINDOW = 8;

  logic              write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic              read_enable  [2];
  logic [ADDR_W-1:0] read_addr    [2];
  logic [ WIDTH-1:0] read_data    [2];

  // Device under test
  if (KIND == 0) begin : g_1rw
    szp_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .en   (write_enable || read_enable[0]),
        .we   (write_enable),
        .addr (write_enable ? write_addr : read_addr[0]),
        .wdata(write_data),
        .rdata(read_data[0])
    );
    assign read_data[1] = '0;
  end else if (KIND == 1) begin : g_1r1w
    szp_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .rd_en  (read_enable[0]),
        .rd_addr(read_addr[0]),
        .rd_data(read_data[0]),
        .wr_en  (write_enable),
        .wr_addr(write_addr),
        .wr_data(write_data)
    );
    assign read_data[1] = '0;
  end else begin : g_2r1w
    szp_ram_2r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rd_en_a  (read_enable[0]),
        .rd_addr_a(read_addr[0]),
        .rd_data_a(read_data[0]),
        .rd_en_b  (read_enable[1]),
        .rd_addr_b(read_addr[1]),
        .rd_data_b(read_data[1]),
        .wr_en    (write_enable),
        .wr_addr  (write_addr),
        .wr_data  (write_data)
    );
  end

  // Check the macro shape that the wrapper picked
`ifdef SZP_SYNTH_MACROS
  if (MACRO_DEPTH != 0 && KIND == 0) begin : g_shape_1rw
    initial begin
      if (g_1rw.u_dut.g_macro.u_macro.MACRO_DEPTH != MACRO_DEPTH ||
          g_1rw.u_dut.g_macro.u_macro.MACRO_WIDTH != MACRO_WIDTH) begin
        fail($sformatf(
             "macro %0dx%0d, expected %0dx%0d",
             g_1rw.u_dut.g_macro.u_macro.MACRO_DEPTH,
             g_1rw.u_dut.g_macro.u_macro.MACRO_WIDTH,
             MACRO_DEPTH,
             MACRO_WIDTH
             ));
      end
    end
  end else if (MACRO_DEPTH != 0 && KIND == 1) begin : g_shape_1r1w
    initial begin
      if (g_1r1w.u_dut.g_macro.u_macro.MACRO_DEPTH != MACRO_DEPTH ||
          g_1r1w.u_dut.g_macro.u_macro.MACRO_WIDTH != MACRO_WIDTH) begin
        fail($sformatf(
             "macro %0dx%0d, expected %0dx%0d",
             g_1r1w.u_dut.g_macro.u_macro.MACRO_DEPTH,
             g_1r1w.u_dut.g_macro.u_macro.MACRO_WIDTH,
             MACRO_DEPTH,
             MACRO_WIDTH
             ));
      end
    end
  end else if (MACRO_DEPTH != 0) begin : g_shape_2r1w
    initial begin
      if (g_2r1w.u_dut.g_macro.u_copy_a.MACRO_DEPTH != MACRO_DEPTH ||
          g_2r1w.u_dut.g_macro.u_copy_a.MACRO_WIDTH != MACRO_WIDTH) begin
        fail($sformatf(
             "macro %0dx%0d, expected %0dx%0d",
             g_2r1w.u_dut.g_macro.u_copy_a.MACRO_DEPTH,
             g_2r1w.u_dut.g_macro.u_copy_a.MACRO_WIDTH,
             MACRO_DEPTH,
             MACRO_WIDTH
             ));
      end
    end
  end else if (KIND == 0) begin : g_flop_1rw
    // Fails to build unless the wrapper kept its flop array
    initial
      $display(
          "%s %0dx%0d: flop array of %0d rows", NAME, DEPTH, WIDTH, $size(g_1rw.u_dut.g_array.mem)
      );
  end else if (KIND == 1) begin : g_flop_1r1w
    initial
      $display(
          "%s %0dx%0d: flop array of %0d rows", NAME, DEPTH, WIDTH, $size(g_1r1w.u_dut.g_array.mem)
      );
  end else begin : g_flop_2r1w
    initial
      $display(
          "%s %0dx%0d: flop array of %0d rows", NAME, DEPTH, WIDTH, $size(g_2r1w.u_dut.g_array.mem)
      );
  end
`endif

  // Reference contents
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];

  // Reads in flight, checked on the next cycle
  bit expect_valid[2];
  logic [WIDTH-1:0] expected[2];

  int unsigned reads_checked;
  int unsigned collisions_checked;
  int unsigned hot_addr;

  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(1) == 0) begin
      return ADDR_W'((hot_addr + $urandom_range(WINDOW - 1)) % DEPTH);
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [WIDTH-1:0] random_row();
    logic [WIDTH-1:0] value;
    for (int word = 0; word < WIDTH; word += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR %s %0dx%0d at %0t: %s", NAME, DEPTH, WIDTH, $time, message);
  endtask

  initial begin
    int unsigned seed;
    int unsigned ports;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed + SEED_OFFSET));
    ports = (KIND == 2) ? 2 : 1;
    write_enable = 1'b0;
    read_enable = '{default: 1'b0};
    write_addr = '0;
    read_addr = '{default: '0};
    write_data = '0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check the reads of the last edge
      for (int port = 0; port < 2; port++) begin
        if (expect_valid[port]) begin
          reads_checked++;
          if (read_data[port] !== expected[port]) begin
            fail($sformatf("port %0d read %0h, expected %0h", port, read_data[port], expected[port]
                 ));
          end
        end
        expect_valid[port] = 1'b0;
      end

      // Pick the next operations
      if (cycle % 64 == 0) hot_addr = $urandom_range(DEPTH - 1);
      write_enable = $urandom_range(2) != 0;
      write_addr   = pick_addr();
      write_data   = random_row();
      for (int port = 0; port < 2; port++) begin
        read_enable[port] = port < ports && $urandom_range(2) != 0;
        read_addr[port]   = pick_addr();
      end
      if (KIND == 0 && write_enable) begin
        read_enable[0] = 1'b0;
      end

      // Expect old data, then apply the write
      for (int port = 0; port < 2; port++) begin
        if (read_enable[port] && written[read_addr[port]]) begin
          expect_valid[port] = 1'b1;
          expected[port] = model[read_addr[port]];
          if (write_enable && write_addr == read_addr[port]) begin
            collisions_checked++;
          end
        end
      end
      if (write_enable) begin
        model[write_addr]   = write_data;
        written[write_addr] = 1'b1;
      end
    end

    @(negedge clk);
    write_enable = 1'b0;
    read_enable  = '{default: 1'b0};
    if (reads_checked < CYCLES / 20) fail($sformatf("only %0d reads checked", reads_checked));
    if (KIND != 0 && collisions_checked < 50) begin
      fail($sformatf("only %0d reads of a row being written", collisions_checked));
    end
    $display("%s %0dx%0d: %0d reads checked, %0d during a write of the same row", NAME, DEPTH,
             WIDTH, reads_checked, collisions_checked);
    done = 1'b1;
  end

endmodule
