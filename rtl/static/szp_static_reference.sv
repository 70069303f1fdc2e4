// Reference price table

module szp_static_reference
  import szp_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = 32768,
    localparam int unsigned INDEX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input logic clk,
    input logic rst,

    szp_rec_if.issue reference,
    input logic [TIMESTAMP_W-1:0] ptp_time,

    input logic read_en,
    input logic [INDEX_W-1:0] read_index,
    output logic read_valid,
    output logic [TIMESTAMP_W-1:0] read_stamp,
    output logic [PRICE_W-1:0] read_price,

    output logic written,
    output logic [31:0] dropped,
    output logic init_busy
);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    logic valid;
    logic [TIMESTAMP_W-1:0] stamp;
    logic [PRICE_W-1:0] price;
  } row_t;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic clear;
    logic [TIMESTAMP_W-1:0] stamp;
    logic [PRICE_W-1:0] price;
  } update_t;

  // The framer has already checked the type
  /* verilator lint_off UNUSEDSIGNAL */
  ref_rec_t incoming;
  /* verilator lint_on UNUSEDSIGNAL */
  logic incoming_ok;
  logic incoming_drop;
  logic push;
  logic pop;

  update_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] head;
  logic [QUEUE_PTR_W-1:0] tail;
  logic [QUEUE_PTR_W:0] count;
  update_t pending;

  logic [INDEX_W-1:0] sweep_index;
  logic write_en;
  logic [INDEX_W-1:0] write_index;
  row_t write_row;
  row_t read_row;

  // Classify the incoming record
  // Reference records take no slot, so a waiting command never holds them
  assign reference.last_beat_hold = 1'b0;

  assign incoming = ref_rec_t'(reference.rec);
  assign incoming_ok = reference.reason == REASON_NONE
      && incoming.instrument_index < 32'(NUM_INSTRUMENTS);
  assign push = reference.valid && incoming_ok && count != (QUEUE_PTR_W + 1)'(QUEUE_DEPTH);
  assign incoming_drop = reference.valid && !push;

  // Count dropped records
  always_ff @(posedge clk) begin
    if (rst) dropped <= '0;
    else if (incoming_drop) dropped <= dropped + 32'd1;
  end

  // Queue updates until a free write cycle
  assign pending = queue[head];
  assign pop = !init_busy && count != '0 && !read_en;

  always_ff @(posedge clk) begin
    if (push) begin
      queue[tail].index <= incoming.instrument_index[INDEX_W-1:0];
      queue[tail].clear <= incoming.flags[REF_FLAG_CLEAR];
      queue[tail].stamp <= ptp_time;
      queue[tail].price <= incoming.price;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) tail <= tail + 1'b1;
      if (pop) head <= head + 1'b1;
      count <= count + (QUEUE_PTR_W + 1)'(push) - (QUEUE_PTR_W + 1)'(pop);
    end
  end

  // Report each table write to the reference framer, which counts the waiting updates
  assign written = pop;

  // Clear every row after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      init_busy   <= 1'b1;
      sweep_index <= '0;
    end else if (init_busy) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == INDEX_W'(NUM_INSTRUMENTS - 1)) init_busy <= 1'b0;
    end
  end

  // Select the write source
  always_comb begin
    write_en    = init_busy || pop;
    write_index = init_busy ? sweep_index : pending.index;
    write_row   = '0;
    if (!init_busy) begin
      write_row.valid = !pending.clear;
      write_row.stamp = pending.stamp;
      write_row.price = pending.price;
    end
  end

  szp_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(row_t))
  ) u_table (
      .clk(clk),
      .rst(rst),
      .rd_en(read_en),
      .rd_addr(read_index),
      .rd_data(read_row),
      .wr_en(write_en),
      .wr_addr(write_index),
      .wr_data(write_row)
  );

  assign read_valid = read_row.valid;
  assign read_stamp = read_row.stamp;
  assign read_price = read_row.price;
endmodule
