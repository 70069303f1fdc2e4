// Handle free list

module szp_order_free_list
  import szp_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    localparam int unsigned INDEX_W = (NUM_HANDLES > 1) ? $clog2(NUM_HANDLES) : 1,
    localparam int unsigned COUNT_W = $clog2(NUM_HANDLES + 1)
) (
    input logic clk,
    input logic rst,

    // Handle freed at L
    input logic push,
    // Handles below NUM_HANDLES need only the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [HANDLE_W-1:0] push_handle,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [GEN_W-1:0] push_generation,

    // Allocation at L
    input logic pop,
    output logic head_valid,
    output logic [HANDLE_W-1:0] head_handle,
    output logic [GEN_W-1:0] head_generation,

    // Fresh and queued handles
    output logic [COUNT_W-1:0] available
);
  localparam int unsigned ENTRY_W = INDEX_W + GEN_W;
  localparam int unsigned BUFFER_DEPTH = 3;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [GEN_W-1:0]   generation;
  } entry_t;

  logic [COUNT_W-1:0] fresh_next;
  logic fresh;
  logic [INDEX_W-1:0] write_pointer;
  logic [INDEX_W-1:0] read_pointer;
  logic [COUNT_W-1:0] stored;
  logic [COUNT_W-1:0] queued;
  logic arriving;
  logic [1:0] buffer_count;
  entry_t buffer[BUFFER_DEPTH];
  entry_t arriving_entry;
  entry_t push_entry;
  entry_t queue_head;

  logic pop_queue;
  logic bypass;
  logic store;
  logic read;

  entry_t next_buffer[BUFFER_DEPTH];
  logic [1:0] next_count;

  // Queue storage
  szp_ram_1r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (read),
      .rd_addr(read_pointer),
      .rd_data(arriving_entry),
      .wr_en  (store),
      .wr_addr(write_pointer),
      .wr_data(push_entry)
  );

  // Present the head
  assign fresh = fresh_next != COUNT_W'(NUM_HANDLES);
  assign queue_head = (buffer_count != 2'd0) ? buffer[0] : arriving_entry;
  assign head_valid = fresh || buffer_count != 2'd0 || arriving;
  assign head_handle = fresh ? HANDLE_W'(fresh_next) : HANDLE_W'(queue_head.index);
  assign head_generation = fresh ? '0 : queue_head.generation;
  assign available = COUNT_W'(NUM_HANDLES) - fresh_next + queued;

  // Decide moves
  assign push_entry = '{index: push_handle[INDEX_W-1:0], generation: push_generation};
  assign pop_queue = pop && !fresh;
  assign bypass = push && stored == '0 && (2'(buffer_count) + 2'(arriving)) < 2'(BUFFER_DEPTH);
  assign store = push && !bypass;
  assign read = stored != '0 && (2'(buffer_count) + 2'(arriving)) < 2'(BUFFER_DEPTH);

  // Shift the buffer, append arrivals and bypassed pushes
  always_comb begin
    entry_t items[BUFFER_DEPTH + 2];
    logic [2:0] count;
    logic [2:0] first;
    count = 3'(buffer_count);
    for (int i = 0; i < BUFFER_DEPTH + 2; i++) items[i] = push_entry;
    for (int i = 0; i < BUFFER_DEPTH; i++) items[i] = buffer[i];
    if (arriving) begin
      items[count] = arriving_entry;
      count = count + 3'd1;
    end
    if (bypass) begin
      items[count] = push_entry;
      count = count + 3'd1;
    end
    first = pop_queue ? 3'd1 : 3'd0;
    for (int i = 0; i < BUFFER_DEPTH; i++) next_buffer[i] = items[i+int'(first)];
    next_count = 2'(count - first);
  end

  // Update pointers and counts
  always_ff @(posedge clk) begin
    if (rst) begin
      fresh_next <= '0;
      write_pointer <= '0;
      read_pointer <= '0;
      stored <= '0;
      queued <= '0;
      arriving <= 1'b0;
      buffer_count <= '0;
    end else begin
      if (pop && fresh) fresh_next <= fresh_next + 1'b1;
      if (store) begin
        write_pointer <= (32'(write_pointer) == NUM_HANDLES - 1) ? '0 : write_pointer + 1'b1;
      end
      if (read) begin
        read_pointer <= (32'(read_pointer) == NUM_HANDLES - 1) ? '0 : read_pointer + 1'b1;
      end
      stored <= stored + COUNT_W'(store) - COUNT_W'(read);
      queued <= queued + COUNT_W'(push) - COUNT_W'(pop_queue);
      arriving <= read;
      buffer_count <= next_count;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BUFFER_DEPTH; i++) buffer[i] <= next_buffer[i];
  end

endmodule
