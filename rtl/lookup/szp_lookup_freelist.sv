// Positions index free list

module szp_lookup_freelist
  import szp_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    localparam int unsigned ROWS = NUM_HANDLES / 2,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned COUNT_W = $clog2(NUM_HANDLES + 1)
) (
    input logic clk,
    input logic rst,

    // Initialization sweep, two indices per row
    input logic init_valid,
    input logic [ROW_W-1:0] init_row,

    // Allocation at L, the second pop may arrive late
    output logic [1:0][AI_INDEX_W-1:0] head,
    output logic [1:0] head_valid,
    input logic pop_first,
    input logic pop_second,

    // Return at L, may arrive late
    input logic push_valid,
    input logic [AI_INDEX_W-1:0] push_index,

    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PREFETCH = 8;
  localparam int unsigned READY = PREFETCH + 2;

  logic [PREFETCH-1:0][AI_INDEX_W-1:0] prefetch;
  logic [3:0] prefetch_count;
  logic [ROW_W:0] read_pointer;
  logic [ROW_W:0] write_pointer;
  logic read_pending;
  logic [1:0][AI_INDEX_W-1:0] read_data;
  logic tail_valid;
  logic [AI_INDEX_W-1:0] tail_index;

  logic read_enable;
  logic write_enable;
  logic [ROW_W-1:0] write_row;
  logic [1:0][AI_INDEX_W-1:0] write_data;

  szp_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(2 * AI_INDEX_W)
  ) u_ram (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (read_enable),
      .rd_addr(read_pointer[ROW_W-1:0]),
      .rd_data(read_data),
      .wr_en  (write_enable),
      .wr_addr(write_row),
      .wr_data(write_data)
  );

  // Line up the prefetched indices, the arriving row and the tail
  logic [READY-1:0][AI_INDEX_W-1:0] ready;
  logic [3:0] ready_count;

  always_comb begin
    ready = '0;
    for (int unsigned index = 0; index < PREFETCH; index++) ready[index] = prefetch[index];
    ready_count = prefetch_count;
    if (read_pending) begin
      ready[prefetch_count] = read_data[0];
      ready[prefetch_count+1] = read_data[1];
      ready_count = prefetch_count + 4'd2;
    end

    head[0] = (ready_count > 0) ? ready[0] : tail_index;
    head[1] = (ready_count > 1) ? ready[1] : tail_index;
    head_valid[0] = ready_count > 0 || tail_valid;
    head_valid[1] = ready_count > 1 || (ready_count == 1 && tail_valid);
  end

  // Read ahead while the prefetch cannot overflow
  assign read_enable = !init_valid && read_pointer != write_pointer
      && 32'(prefetch_count) + (read_pending ? 32'd2 : 32'd0) <= 4;

  // Pair returned indices, straight into the prefetch when it has room
  logic tail_kept;
  logic pair_ready;
  logic pair_bypass;

  always_comb begin
    case ({
      pop_first, pop_second
    })
      2'b00:   tail_kept = tail_valid;
      2'b11:   tail_kept = tail_valid && ready_count >= 4'd2;
      default: tail_kept = tail_valid && ready_count >= 4'd1;
    endcase
    pair_ready = push_valid && tail_kept;
    pair_bypass = 32'(ready_count) + (read_enable ? 32'd2 : 32'd0) <= 4;

    write_enable = 1'b0;
    write_row = write_pointer[ROW_W-1:0];
    write_data = {push_index, tail_index};
    if (init_valid) begin
      write_enable = 1'b1;
      write_row = init_row;
      write_data[0] = AI_INDEX_W'({init_row, 1'b0});
      write_data[1] = AI_INDEX_W'({init_row, 1'b1});
    end else if (pair_ready && !pair_bypass) begin
      write_enable = 1'b1;
    end
  end

  // Shift the prefetch by the number of pops and append a bypassed pair
  function automatic logic [PREFETCH-1:0][AI_INDEX_W-1:0] shifted(
      input logic [READY-1:0][AI_INDEX_W-1:0] entries, input logic [3:0] available,
      input int unsigned amount, input logic append, input logic [1:0][AI_INDEX_W-1:0] pair);
    logic [3:0] left;
    left = (32'(available) > amount) ? available - 4'(amount) : 4'd0;
    for (int unsigned index = 0; index < PREFETCH; index++) begin
      shifted[index] = (index + amount < READY) ? entries[index+amount] : '0;
      if (append && index == 32'(left)) shifted[index] = pair[0];
      if (append && index == 32'(left) + 1) shifted[index] = pair[1];
    end
  endfunction

  function automatic logic [3:0] remaining(input logic [3:0] available, input int unsigned amount,
                                           input logic append);
    remaining = (32'(available) > amount) ? available - 4'(amount) : 4'd0;
    if (append) remaining = remaining + 4'd2;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      prefetch_count <= '0;
      read_pointer <= '0;
      write_pointer <= '0;
      read_pending <= 1'b0;
      tail_valid <= 1'b0;
      count <= '0;
    end else if (init_valid) begin
      write_pointer <= {1'b0, init_row} + 1'b1;
      count <= COUNT_W'(2 * (32'(init_row) + 1));
    end else begin
      logic append;
      append = pair_ready && pair_bypass;
      read_pending <= read_enable;
      if (read_enable) read_pointer <= read_pointer + 1'b1;

      case ({
        pop_first, pop_second
      })
        2'b00: begin
          prefetch <= shifted(ready, ready_count, 0, append, write_data);
          prefetch_count <= remaining(ready_count, 0, append);
        end
        2'b11: begin
          prefetch <= shifted(ready, ready_count, 2, append, write_data);
          prefetch_count <= remaining(ready_count, 2, append);
        end
        default: begin
          prefetch <= shifted(ready, ready_count, 1, append, write_data);
          prefetch_count <= remaining(ready_count, 1, append);
        end
      endcase

      if (push_valid && !tail_kept) begin
        tail_valid <= 1'b1;
        tail_index <= push_index;
      end else begin
        tail_valid <= 1'b0;
        if (!push_valid) tail_valid <= tail_kept;
      end
      if (write_enable) write_pointer <= write_pointer + 1'b1;

      count <= count - COUNT_W'(pop_first) - COUNT_W'(pop_second) + COUNT_W'(push_valid);
    end
  end

endmodule
