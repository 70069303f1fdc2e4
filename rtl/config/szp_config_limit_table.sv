// Limit table with two epoch-tagged versions per entry

module szp_config_limit_table
  import szp_pkg::*;
#(
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned STORED_W = LIMIT_ENTRY_W,
    // Pipeline reads come a cycle ahead on ahead_en and ahead_index
    parameter bit READ_AHEAD = 1'b0,
    localparam int unsigned RAM_DEPTH = (DEPTH < 2) ? 2 : DEPTH,
    localparam int unsigned ADDR_W = $clog2(RAM_DEPTH)
) (
    input logic clk,
    input logic rst,

    szp_limit_read_if.table_port read,

    input logic access_request,
    input logic access_write,
    input logic [ADDR_W-1:0] access_index,
    input logic access_version,
    input logic [EPOCH_W-1:0] access_tag,
    input logic [STORED_W-1:0] access_data,
    output logic access_grant,
    output logic [EPOCH_W-1:0] stored_tag[2],
    output logic [LIMIT_ENTRY_W-1:0] stored_data[2],

    output logic init_busy
);
  localparam int unsigned ROW_W = EPOCH_W + STORED_W;

  typedef struct packed {
    logic [EPOCH_W-1:0]  tag;
    logic [STORED_W-1:0] data;
  } row_t;

  logic [ADDR_W-1:0] sweep_index;
  logic [ADDR_W-1:0] read_index;
  logic read_enable;
  logic ram_enable[2];
  logic ram_write[2];
  logic [ADDR_W-1:0] ram_index;
  row_t ram_write_row;
  row_t ram_read_row[2];

  logic [EPOCH_W-1:0] epoch_s1;
  logic [1:0] select;
  logic [LIMIT_ENTRY_W-1:0] read_data;

  // Clear both versions of every row after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      init_busy   <= 1'b1;
      sweep_index <= '0;
    end else if (init_busy) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == ADDR_W'(RAM_DEPTH - 1)) init_busy <= 1'b0;
    end
  end

  // Pipeline reads always win; staging takes a cycle without one. A table that reads
  // ahead takes every access a cycle after it is presented, the staging engine's too.
  if (READ_AHEAD) begin : g_read_ahead
    assign read_enable = read.ahead_en;
    assign read_index  = (DEPTH < 2) ? '0 : read.ahead_index[ADDR_W-1:0];
  end else begin : g_read_direct
    assign read_enable = read.rd_en;
    assign read_index  = (DEPTH < 2) ? '0 : read.rd_index[ADDR_W-1:0];
  end

  assign access_grant = access_request && !read_enable && !init_busy;

  always_comb begin
    ram_index = read_enable ? read_index : access_index;
    ram_write_row.tag = access_tag;
    ram_write_row.data = access_data;
    for (int v = 0; v < 2; v++) begin
      ram_enable[v] = read_enable || access_grant;
      ram_write[v]  = access_grant && access_write && access_version == 1'(v);
    end
    if (init_busy) begin
      ram_index = sweep_index;
      ram_write_row = '0;
      for (int v = 0; v < 2; v++) begin
        ram_enable[v] = 1'b1;
        ram_write[v]  = 1'b1;
      end
    end
  end

  for (genvar v = 0; v < 2; v++) begin : g_version
    szp_ram_1rw #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(ROW_W),
        .READ_AHEAD(READ_AHEAD)
    ) u_ram (
        .clk(clk),
        .rst(rst),
        .en(ram_enable[v]),
        .we(ram_write[v]),
        .addr(ram_index),
        .wdata(ram_write_row),
        .rdata(ram_read_row[v])
    );
  end

  // Select the version of the reader's epoch
  always_ff @(posedge clk) begin
    epoch_s1 <= read.rd_epoch;
  end

  szp_config_version_select u_select (
      .tag_0 (ram_read_row[0].tag),
      .tag_1 (ram_read_row[1].tag),
      .epoch (epoch_s1),
      .select(select)
  );

  always_comb begin
    read_data = '0;
    read_data[STORED_W-1:0] = ({STORED_W{select[0]}} & ram_read_row[0].data)
        | ({STORED_W{select[1]}} & ram_read_row[1].data);
  end

  always_ff @(posedge clk) begin
    read.rd_data <= read_data;
  end

  // Raw rows for the staging engine, valid the cycle after a granted read reaches the RAMs
  always_comb begin
    for (int v = 0; v < 2; v++) begin
      stored_tag[v] = ram_read_row[v].tag;
      stored_data[v] = '0;
      stored_data[v][STORED_W-1:0] = ram_read_row[v].data;
    end
  end
endmodule
