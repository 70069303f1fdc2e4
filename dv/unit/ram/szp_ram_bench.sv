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
    parameter int unsigned SEED_OFFSET = 0,
    // Present the read, or the whole access of a 1RW, a cycle ahead
    parameter bit          AHEAD       = 1'b0
) (
    input  logic        clk,
    output bit          done,
    output int unsigned errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam string NAME = (KIND == 0) ? (AHEAD ? "1rw ahead" : "1rw")
      : (KIND == 1) ? (AHEAD ? "1r1w ahead" : "1r1w") : (AHEAD ? "2r1w ahead" : "2r1w");
  localparam int unsigned LATENCY = AHEAD ? 2 : 1;
  localparam int unsigned WINDOW = 8;

  // Rows per tile for the pair phase, and the relations it counts
  localparam int unsigned TILE_DEPTH = (MACRO_DEPTH != 0) ? MACRO_DEPTH : 32;
  localparam int unsigned TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned PAIR_CYCLES = 8;
  localparam int unsigned MIN_PAIRS = 100;
  localparam int unsigned SAME_ADDRESS = 0;
  localparam int unsigned SAME_TILE = 1;
  localparam int unsigned OTHER_TILE = 2;
  localparam int unsigned RELATIONS = 3;
  localparam string RELATION_NAME[RELATIONS] = '{"same address", "same tile", "other tile"};

  logic              rst;
  logic              write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic              read_enable  [2];
  logic [ADDR_W-1:0] read_addr    [2];
  logic [ WIDTH-1:0] read_data    [2];

  // Write port of the two-port wrappers, a cycle behind the reads when they go ahead
  logic              port_write_enable;
  logic [ADDR_W-1:0] port_write_addr;
  logic [ WIDTH-1:0] port_write_data;

  // Device under test
  if (KIND == 0) begin : g_1rw
    szp_ram_1rw #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .READ_AHEAD(AHEAD)
    ) u_dut (
        .clk  (clk),
        .rst  (rst),
        .en   (write_enable || read_enable[0]),
        .we   (write_enable),
        .addr (write_enable ? write_addr : read_addr[0]),
        .wdata(write_data),
        .rdata(read_data[0])
    );
    assign read_data[1] = '0;
  end else if (KIND == 1) begin : g_1r1w
    szp_ram_1r1w #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .READ_AHEAD(AHEAD)
    ) u_dut (
        .clk    (clk),
        .rst    (rst),
        .rd_en  (read_enable[0]),
        .rd_addr(read_addr[0]),
        .rd_data(read_data[0]),
        .wr_en  (port_write_enable),
        .wr_addr(port_write_addr),
        .wr_data(port_write_data)
    );
    assign read_data[1] = '0;
  end else begin : g_2r1w
    szp_ram_2r1w #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .READ_AHEAD(AHEAD)
    ) u_dut (
        .clk      (clk),
        .rst      (rst),
        .rd_en_a  (read_enable[0]),
        .rd_addr_a(read_addr[0]),
        .rd_data_a(read_data[0]),
        .rd_en_b  (read_enable[1]),
        .rd_addr_b(read_addr[1]),
        .rd_data_b(read_data[1]),
        .wr_en    (port_write_enable),
        .wr_addr  (port_write_addr),
        .wr_data  (port_write_data)
    );
  end

  // Delay the write by a cycle when the reads go ahead, so both reach the tiles together
  if (AHEAD && KIND != 0) begin : g_write_behind
    always @(posedge clk) begin
      port_write_enable <= write_enable;
      port_write_addr   <= write_addr;
      port_write_data   <= write_data;
    end
  end else begin : g_write_direct
    assign port_write_enable = write_enable;
    assign port_write_addr   = write_addr;
    assign port_write_data   = write_data;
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

  // Reads in flight, checked LATENCY cycles after they are presented
  bit expect_valid[LATENCY][2];
  logic [WIDTH-1:0] expected[LATENCY][2];

  int unsigned reads_checked;
  int unsigned reset_reads_checked;
  logic [ADDR_W-1:0] probe_addr;
  int unsigned collisions_checked;
  int unsigned hot_addr;

  // Address pair of the pair phase
  logic [ADDR_W-1:0] pair_addr[2];

  // Back-to-back counts by relation to the last cycle's write
  int unsigned reads_after_write[RELATIONS];
  int unsigned writes_after_write[RELATIONS];
  bit last_write_enable;
  logic [ADDR_W-1:0] last_write_addr;

  function automatic int unsigned relation(input int unsigned first, input int unsigned second);
    if (first == second) return SAME_ADDRESS;
    if (first / TILE_DEPTH == second / TILE_DEPTH) return SAME_TILE;
    return OTHER_TILE;
  endfunction

  // Pick a base row and a partner with the given relation
  task automatic pick_pair(input int unsigned wanted);
    int unsigned base;
    int unsigned tile;
    int unsigned partner;
    base = $urandom_range(DEPTH - 1);
    tile = base / TILE_DEPTH;
    partner = base;
    if (wanted == SAME_TILE && DEPTH > 1) begin
      do begin
        partner = tile * TILE_DEPTH + $urandom_range(TILE_DEPTH - 1);
      end while (partner == base || partner >= DEPTH);
    end else if (wanted == OTHER_TILE && TILES > 1) begin
      do begin
        partner = $urandom_range(DEPTH - 1);
      end while (partner / TILE_DEPTH == tile);
    end
    pair_addr[0] = ADDR_W'(base);
    pair_addr[1] = ADDR_W'(partner);
  endtask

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
    rst = 1'b1;
    write_enable = 1'b0;
    read_enable = '{default: 1'b0};
    write_addr = '0;
    read_addr = '{default: '0};
    write_data = '0;

    // Leave reset
    repeat (3) @(negedge clk);
    rst = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check the reads that are due
      for (int port = 0; port < 2; port++) begin
        if (expect_valid[LATENCY-1][port]) begin
          reads_checked++;
          if (read_data[port] !== expected[LATENCY-1][port]) begin
            fail($sformatf("port %0d read %0h, expected %0h", port, read_data[port],
                           expected[LATENCY-1][port]));
          end
        end
        for (int stage = LATENCY - 1; stage > 0; stage--) begin
          expect_valid[stage][port] = expect_valid[stage-1][port];
          expected[stage][port] = expected[stage-1][port];
        end
        expect_valid[0][port] = 1'b0;
      end

      // Pick the next operations, in the first half from one address pair at a time
      if (cycle % 64 == 0) hot_addr = $urandom_range(DEPTH - 1);
      if (cycle < CYCLES / 2) begin
        if (cycle % PAIR_CYCLES == 0) pick_pair((cycle / PAIR_CYCLES) % RELATIONS);
        write_enable = (KIND == 0) ? $urandom_range(1) != 0 : $urandom_range(3) != 0;
        write_addr   = pair_addr[$urandom_range(1)];
        for (int port = 0; port < 2; port++) begin
          read_enable[port] = port < ports && $urandom_range(3) != 0;
          read_addr[port]   = pair_addr[$urandom_range(1)];
        end
      end else begin
        write_enable = $urandom_range(2) != 0;
        write_addr   = pick_addr();
        for (int port = 0; port < 2; port++) begin
          read_enable[port] = port < ports && $urandom_range(2) != 0;
          read_addr[port]   = pick_addr();
        end
      end
      write_data = random_row();
      if (KIND == 0 && write_enable) begin
        read_enable[0] = 1'b0;
      end

      // Expect old data, then apply the write
      for (int port = 0; port < 2; port++) begin
        if (read_enable[port] && written[read_addr[port]]) begin
          expect_valid[0][port] = 1'b1;
          expected[0][port] = model[read_addr[port]];
          if (write_enable && write_addr == read_addr[port]) begin
            collisions_checked++;
          end
          if (last_write_enable) begin
            reads_after_write[relation(read_addr[port], last_write_addr)]++;
          end
        end
      end
      if (write_enable && last_write_enable) begin
        writes_after_write[relation(write_addr, last_write_addr)]++;
      end
      if (write_enable) begin
        model[write_addr]   = write_data;
        written[write_addr] = 1'b1;
      end
      last_write_enable = write_enable;
      last_write_addr   = write_addr;
    end

    @(negedge clk);
    write_enable = 1'b0;
    read_enable  = '{default: 1'b0};

    // Present writes to a written row during reset, which must not land
    probe_addr   = '0;
    for (int unsigned row = DEPTH; row > 0; row--) begin
      if (written[row-1]) probe_addr = ADDR_W'(row - 1);
    end
    for (int unsigned cycle = 0; cycle < 2; cycle++) begin
      @(negedge clk);
      rst          = 1'b1;
      write_enable = 1'b1;
      write_addr   = probe_addr;
      write_data   = ~model[probe_addr];
    end

    // Hold reset while a delayed write reaches the port
    if (AHEAD) begin
      @(negedge clk);
      write_enable = 1'b0;
    end

    // Read the row back after reset
    @(negedge clk);
    rst          = 1'b0;
    write_enable = 1'b0;
    for (int port = 0; port < ports; port++) begin
      read_enable[port] = 1'b1;
      read_addr[port]   = probe_addr;
    end
    @(negedge clk);
    read_enable = '{default: 1'b0};
    if (AHEAD) @(negedge clk);
    for (int port = 0; port < ports; port++) begin
      reset_reads_checked++;
      if (read_data[port] !== model[probe_addr]) begin
        fail($sformatf(
             "port %0d read %0h after a write during reset, expected %0h",
             port,
             read_data[port],
             model[probe_addr]
             ));
      end
    end

    if (reset_reads_checked != ports) fail("no read after a write during reset");
    if (reads_checked < CYCLES / 20) fail($sformatf("only %0d reads checked", reads_checked));
    if (KIND != 0 && collisions_checked < 50) begin
      fail($sformatf("only %0d reads of a row being written", collisions_checked));
    end
    $display("%s %0dx%0d: %0d reads checked, %0d during a write of the same row", NAME, DEPTH,
             WIDTH, reads_checked, collisions_checked);

    // Check that every back-to-back relation was exercised
    for (int unsigned kind = 0; kind < RELATIONS; kind++) begin
      if (kind == OTHER_TILE && TILES == 1) continue;
      if (reads_after_write[kind] < MIN_PAIRS) begin
        fail($sformatf(
             "only %0d reads of the %s after a write", reads_after_write[kind], RELATION_NAME[kind]
             ));
      end
      if (writes_after_write[kind] < MIN_PAIRS) begin
        fail(
            $sformatf(
            "only %0d writes of the %s after a write", writes_after_write[kind], RELATION_NAME[kind]
            ));
      end
      $display("%s %0dx%0d: %s after a write: %0d reads, %0d writes", NAME, DEPTH, WIDTH,
               RELATION_NAME[kind], reads_after_write[kind], writes_after_write[kind]);
    end
    done = 1'b1;
  end

endmodule
