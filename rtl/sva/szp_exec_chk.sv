// Execution lane checks

module szp_exec_chk
  import szp_pkg::*;
  import szp_order_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536
) (
    input logic clk,
    input logic rst,
    input logic changed,
    input logic [NOTIONAL_W-1:0] reserved_after,
    input logic [NOTIONAL_W-1:0] reserved_prior,
    input logic [QTY_W-1:0] reserved_qty_after,
    input logic [QTY_W-1:0] reserved_qty_prior,
    input logic near,
    input logic [NOTIONAL_W-1:0] alt_reserved,
    input logic [NOTIONAL_W-1:0] alt_prior,
    input logic [QTY_W-1:0] alt_reserved_qty,
    input logic [QTY_W-1:0] alt_prior_qty,
    input logic [NOTIONAL_W-1:0] release_notional,
    input logic [POSITION_W-1:0] release_qty,
    input logic [1:0] release_alt_on,
    input logic [NOTIONAL_W-1:0] release_notional_alt,
    input logic [POSITION_W-1:0] release_qty_alt,
    input logic apply,
    input logic [ANOMALY_W-1:0] delta_anomaly,
    input logic exec_write_valid,
    input logic [HANDLE_W-1:0] exec_write_handle,
    input logic exec_write_closed,
    input logic [NOTIONAL_W-1:0] exec_write_reserved,
    input logic [QTY_W-1:0] exec_write_reserved_qty,
    input logic free_valid,
    input logic [ANOMALY_W-1:0] anomaly,
    input logic report_matched,
    input logic report_sell,
    input logic order_sell,
    input logic delta_sell
);
  localparam logic [ANOMALY_W-1:0] OUTCOME = ANOMALY_W'((1 << ANOMALY_UNKNOWN)
      | (1 << ANOMALY_LATE_FILL) | (1 << ANOMALY_OVERFILL) | (1 << ANOMALY_UNATTRIBUTED)
      | (1 << ANOMALY_UNEXPECTED));
  localparam logic [ANOMALY_W-1:0] MALFORMED = ANOMALY_W'(1 << ANOMALY_MALFORMED);

  bit armed;
  always_ff @(posedge clk) armed <= 1'b1;

  // A report never raises the reservation it releases
  assert property (@(posedge clk) disable iff (rst || !armed)
      changed |-> reserved_after <= reserved_prior && reserved_qty_after <= reserved_qty_prior)
  else $error("szp_exec_chk: report raised a reservation");

  assert property (@(posedge clk) disable iff (rst || !armed)
      changed && near |-> alt_reserved <= alt_prior && alt_reserved_qty <= alt_prior_qty)
  else $error("szp_exec_chk: report raised the reservation of an accepted replace");

  assert property (@(posedge clk) disable iff (rst || !armed)
      !changed |-> release_notional == '0 && release_qty == '0 && release_notional_alt == '0
      && release_qty_alt == '0)
  else $error("szp_exec_chk: release from a report that changes no order");

  // At most one undecided replace ahead of a report
  assert property (@(posedge clk) disable iff (rst || !armed) $onehot0(release_alt_on))
  else $error("szp_exec_chk: release depends on two replaces");

  assert property (@(posedge clk) disable iff (rst || !armed)
      !apply |-> release_notional == '0 && (delta_anomaly & ~MALFORMED) == '0)
  else $error("szp_exec_chk: ledger change from a malformed or empty slot");

  // A closed order keeps no reservation
  assert property (@(posedge clk) disable iff (rst || !armed)
      exec_write_valid && exec_write_closed |-> exec_write_reserved == '0
      && exec_write_reserved_qty == '0)
  else $error("szp_exec_chk: closed order keeps a reservation");

  assert property (@(posedge clk) disable iff (rst || !armed)
      exec_write_valid |-> 32'(exec_write_handle) < NUM_HANDLES)
  else $error("szp_exec_chk: write out of range");

  assert property (@(posedge clk) disable iff (rst || !armed)
      free_valid |-> exec_write_valid && exec_write_closed)
  else $error("szp_exec_chk: free without a closing write");

  // A report matches only an order of its own side
  assert property (@(posedge clk) disable iff (rst || !armed)
      apply && report_matched |-> order_sell == report_sell)
  else $error("szp_exec_chk: report matched an order of the other side");

  // The exposure unit signs a fill by the report's side, so releases must use the same side
  assert property (@(posedge clk) disable iff (rst || !armed) apply |-> delta_sell == report_sell)
  else $error("szp_exec_chk: release side differs from the report's side");

  // One outcome per report
  assert property (@(posedge clk) disable iff (rst || !armed) $onehot0(anomaly & OUTCOME))
  else $error("szp_exec_chk: more than one outcome flagged %b", anomaly);

endmodule

bind szp_exec szp_exec_chk #(
    .NUM_HANDLES(NUM_HANDLES)
) u_exec_chk (
    .clk                    (clk),
    .rst                    (rst),
    .changed                (ex[8].valid && ex[8].changed),
    .reserved_after         (ex[8].row.reserved),
    .reserved_prior         (ex[8].reserved_prior),
    .reserved_qty_after     (ex[8].row.reserved_qty),
    .reserved_qty_prior     (ex[8].reserved_qty_prior),
    .near                   (ex[8].near_variant),
    .alt_reserved           (ex[8].alt_reserved),
    .alt_prior              (ex[8].alt_prior),
    .alt_reserved_qty       (ex[8].alt_reserved_qty),
    .alt_prior_qty          (ex[8].alt_prior_qty),
    .release_notional       (delta.release_notional),
    .release_qty            (delta.release_qty),
    .release_alt_on         (delta.release_alt_on),
    .release_notional_alt   (delta.release_notional_alt),
    .release_qty_alt        (delta.release_qty_alt),
    .apply                  (delta.apply),
    .delta_anomaly          (delta.anomaly),
    .exec_write_valid       (link.exec_write.valid),
    .exec_write_handle      (link.exec_write.handle),
    .exec_write_closed      (link.exec_write.row.closed),
    .exec_write_reserved    (link.exec_write.row.reserved),
    .exec_write_reserved_qty(link.exec_write.row.reserved_qty),
    .free_valid             (link.free_valid),
    .anomaly                (anomaly),
    .report_matched         (ex[8].matched && !ex[8].reallocated),
    .report_sell            (ex[8].report_sell),
    .order_sell             (ex[8].copy.order.sell),
    .delta_sell             (delta.sell)
);
