// Static check assertions

module szp_static_chk
  import szp_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_busy,
    input logic reference_valid,
    input logic reference_push,
    input logic reference_drop,
    input logic reference_ok,
    input logic reference_read,
    input logic reference_write,
    input logic [2:0] reference_count,
    input reason_e reason
);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned MAX_WAIT = 2 * MAX_SESSIONS;

  int unsigned blocked;
  logic [2:0] queued;
  logic [2:0] waiting;

  // Count cycles in which a queued update could not be written
  always_ff @(posedge clk) begin
    if (rst || reference_count == '0 || reference_write) blocked <= 0;
    else if (!init_busy) blocked <= blocked + 1;
  end

  // Count updates from the cycle after their record completes up to their table write
  always_ff @(posedge clk) begin
    if (rst) queued <= '0;
    else queued <= waiting - 3'(reference_write);
  end

  assign waiting = queued + 3'(reference_valid && reference_ok);

  // Check that a third update never waits
  assert property (@(posedge clk) disable iff (rst) waiting <= 3'd2);

  // Table writes and the order read share no cycle
  assert property (@(posedge clk) disable iff (rst) !(reference_write && reference_read));

  // An update never waits longer than the order slots allow
  assert property (@(posedge clk) disable iff (rst) blocked <= MAX_WAIT);

  // The queue never overflows while the framer honours hold
  assert property (@(posedge clk) disable iff (rst) !(reference_valid && reference_ok
      && reference_count == 3'(QUEUE_DEPTH)));
  assert property (@(posedge clk) disable iff (rst) reference_count <= 3'(QUEUE_DEPTH));
  assert property (@(posedge clk) disable iff (rst) !(reference_push && reference_drop));

  // The sweep runs once per reset
  assert property (@(posedge clk) disable iff (rst) !init_busy |=> !init_busy);
  assert property (@(posedge clk) disable iff (rst) init_busy |-> !reference_read);

  // Only static reasons leave the unit
  assert property (@(posedge clk) disable iff (rst) reason == REASON_NONE
      || reason == REASON_UNKNOWN_INSTRUMENT
      || (reason >= REASON_RESTRICTED && reason <= REASON_MAX_NOTIONAL));
endmodule

bind szp_static szp_static_chk u_static_chk (
    .clk(clk),
    .rst(rst),
    .init_busy(init_busy),
    .reference_valid(reference.valid),
    .reference_push(u_reference.push),
    .reference_drop(u_reference.incoming_drop),
    .reference_ok(u_reference.incoming_ok),
    .reference_read(check[3]),
    .reference_write(u_reference.pop),
    .reference_count(u_reference.count),
    .reason(reason_s9)
);
