// Synchronous FIFO

module szp_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32,
    parameter bit USE_RAM = (DEPTH * WIDTH > 4096),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic               full,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic [COUNT_W-1:0] count,
    input  logic [COUNT_W-1:0] almost_full_level,
    output logic               almost_full
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic               push_fire;
  logic               pop_fire;
  logic [COUNT_W-1:0] count_next;

  // Accept transfers outside reset only
  assign push_fire = push && !full && !rst;
  assign pop_fire  = pop && !empty && !rst;

  // Track occupancy
  always_comb begin
    count_next = count;
    if (push_fire && !pop_fire) begin
      count_next = count + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_next = count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      count <= '0;
      full  <= 1'b0;
    end else begin
      count <= count_next;
      full  <= count_next == FULL_COUNT;
    end
  end

  assign almost_full = count >= almost_full_level;

  if (!USE_RAM) begin : g_flop
    logic [WIDTH-1:0] slots[DEPTH];
    logic [ADDR_W-1:0] write_addr;
    logic [ADDR_W-1:0] read_addr;

    // Store entry
    always_ff @(posedge clk) begin
      if (push_fire) begin
        slots[write_addr] <= push_data;
      end
    end

    // Advance pointers
    always_ff @(posedge clk) begin
      if (rst) begin
        write_addr <= '0;
        read_addr  <= '0;
        empty      <= 1'b1;
      end else begin
        if (push_fire) begin
          write_addr <= (write_addr == LAST_ADDR) ? '0 : write_addr + 1'b1;
        end
        if (pop_fire) begin
          read_addr <= (read_addr == LAST_ADDR) ? '0 : read_addr + 1'b1;
        end
        empty <= count_next == '0;
      end
    end

    assign pop_data = slots[read_addr];

  end else begin : g_ram
    // Entries live in the RAM and in a two-entry output stage. The head of the
    // FIFO is always in the stage, so empty can be asserted for up to two
    // cycles while count is nonzero and the next entry is still in the RAM.
    logic [ ADDR_W-1:0] write_addr;
    logic [ ADDR_W-1:0] read_addr;
    logic [COUNT_W-1:0] stored;
    logic               read_pending;
    logic [        1:0] staged;
    logic [        1:0] staged_after_pop;
    logic [  WIDTH-1:0] stage_data       [2];
    logic [  WIDTH-1:0] ram_rd_data;
    logic               bypass;
    logic               ram_write;
    logic               read_issue;
    logic               arrive;
    logic [  WIDTH-1:0] arrive_data;

    // Route pushes and reads
    assign staged_after_pop = staged - {1'b0, pop_fire};
    assign bypass = push_fire && stored == '0 && !read_pending && staged_after_pop != 2'd2;
    assign ram_write = push_fire && !bypass;
    assign read_issue = !rst && stored != '0 && (staged_after_pop + {1'b0, read_pending}) < 2'd2;
    assign arrive = read_pending || bypass;
    assign arrive_data = read_pending ? ram_rd_data : push_data;

    szp_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rst    (rst),
        .rd_en  (read_issue),
        .rd_addr(read_addr),
        .rd_data(ram_rd_data),
        .wr_en  (ram_write),
        .wr_addr(write_addr),
        .wr_data(push_data)
    );

    // Advance pointers and stage occupancy
    always_ff @(posedge clk) begin
      if (rst) begin
        write_addr   <= '0;
        read_addr    <= '0;
        stored       <= '0;
        read_pending <= 1'b0;
        staged       <= '0;
      end else begin
        if (ram_write) begin
          write_addr <= (write_addr == LAST_ADDR) ? '0 : write_addr + 1'b1;
        end
        if (read_issue) begin
          read_addr <= (read_addr == LAST_ADDR) ? '0 : read_addr + 1'b1;
        end
        stored       <= stored + COUNT_W'(ram_write) - COUNT_W'(read_issue);
        read_pending <= read_issue;
        staged       <= staged_after_pop + {1'b0, arrive};
      end
    end

    // Shift the stage and append the arriving entry
    always_ff @(posedge clk) begin
      if (pop_fire) begin
        stage_data[0] <= stage_data[1];
      end
      if (arrive) begin
        if (staged_after_pop == '0) begin
          stage_data[0] <= arrive_data;
        end else begin
          stage_data[1] <= arrive_data;
        end
      end
    end

    assign pop_data = stage_data[0];
    assign empty = staged == '0;
  end

endmodule
