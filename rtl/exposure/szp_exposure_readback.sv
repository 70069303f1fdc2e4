// Ledger readback responses

module szp_exposure_readback
  import szp_pkg::*;
  import szp_exposure_pkg::*;
(
    input logic clk,
    input logic rst,

    // Ledger stage
    input logic request,
    input logic position_table,
    input logic account_ok,
    input logic exists,
    input account_order_t account_order,
    input account_exec_t account_exec,
    input position_order_t position_order,
    input position_exec_t position_exec,

    szp_readback_if.responder response
);
  localparam int unsigned FIELD_W = 128;

  logic request_q;
  logic position_table_q;
  logic hit_q;
  account_order_t account_order_q;
  account_exec_t account_exec_q;
  position_order_t position_order_q;
  position_exec_t position_exec_q;

  logic request_split;
  logic position_table_split;
  logic hit_split;
  nsplit_t open_buy_split;
  nsplit_t open_sell_split;
  qsplit_t open_buy_qty_split;
  qsplit_t open_sell_qty_split;
  notional_t net_split;
  notional_t gross_split;
  logic [POSITION_W-1:0] position_split;
  notional_t position_net_split;

  // Hold the row as the request saw it
  always_ff @(posedge clk) begin
    if (rst) begin
      request_q <= 1'b0;
    end else begin
      request_q <= request;
    end
    position_table_q <= position_table;
    hit_q <= position_table ? exists : account_ok;
    account_order_q <= account_order;
    account_exec_q <= account_exec;
    position_order_q <= position_order;
    position_exec_q <= position_exec;
  end

  // Subtract released from reserved, low halves first
  always_ff @(posedge clk) begin
    if (rst) begin
      request_split <= 1'b0;
    end else begin
      request_split <= request_q;
    end
    position_table_split <= position_table_q;
    hit_split <= hit_q;
    open_buy_split <= nsub(nterm(account_order_q.reserved_buy), nterm(account_exec_q.released_buy));
    open_sell_split <= nsub(
        nterm(account_order_q.reserved_sell), nterm(account_exec_q.released_sell)
    );
    open_buy_qty_split <= qsub(
        qterm(position_order_q.reserved_buy), qterm(position_exec_q.released_buy)
    );
    open_sell_qty_split <= qsub(
        qterm(position_order_q.reserved_sell), qterm(position_exec_q.released_sell)
    );
    net_split <= account_exec_q.net;
    gross_split <= account_exec_q.gross;
    position_split <= position_exec_q.position[POSITION_W-1:0];
    position_net_split <= position_exec_q.net;
  end

  // Format the response
  always_ff @(posedge clk) begin
    logic [511:0] data;
    // Open quantities are reported in 64 bits
    // verilator lint_off UNUSEDSIGNAL
    qty_t open_buy_qty;
    qty_t open_sell_qty;
    // verilator lint_on UNUSEDSIGNAL
    data = '0;
    open_buy_qty = qresolve(open_buy_qty_split);
    open_sell_qty = qresolve(open_sell_qty_split);
    if (hit_split) begin
      if (position_table_split) begin
        data[0+:POSITION_W] = position_split;
        data[64+:POSITION_W] = open_buy_qty[POSITION_W-1:0];
        data[128+:POSITION_W] = open_sell_qty[POSITION_W-1:0];
        data[2*FIELD_W+:FIELD_W] = FIELD_W'($signed(position_net_split));
      end else begin
        data[0+:FIELD_W] = FIELD_W'(nresolve(open_buy_split));
        data[FIELD_W+:FIELD_W] = FIELD_W'(nresolve(open_sell_split));
        data[2*FIELD_W+:FIELD_W] = FIELD_W'($signed(net_split));
        data[3*FIELD_W+:FIELD_W] = FIELD_W'(gross_split);
      end
    end
    if (rst) begin
      response.resp_valid <= 1'b0;
    end else begin
      response.resp_valid <= request_split;
    end
    response.resp_hit  <= hit_split;
    response.resp_data <= data;
  end

endmodule
