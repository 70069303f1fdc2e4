// Forwarded ledger view of one lane

module szp_exposure_view
  import szp_pkg::*;
  import szp_exposure_pkg::*;
(
    input logic clk,

    // Matches of the record at each stage with the slot at L
    // Shared structs are used only in part
    // verilator lint_off UNUSEDSIGNAL
    input capture_t [WINDOW-1:0] capture,
    input ledger_event_t ledger_event,
    // verilator lint_on UNUSEDSIGNAL

    // Positions lookup at stage 3
    input logic lookup_hit,
    input logic [AI_INDEX_W-1:0] lookup_index,

    // Row data at stage 6, read at stage 4 from an address presented at stage 3
    input logic row_valid,
    input account_order_t account_order_row,
    input account_exec_t account_exec_row,
    input position_order_row_t position_order_row,
    input position_exec_row_t position_exec_row,

    output locate_t locate_ahead,
    output view_t   view_merged,
    output view_t   view_check,
    output view_t   view_ledger
);
  localparam int unsigned READ_STAGE = 4;
  localparam int unsigned MERGE_STAGE = 6;
  localparam int unsigned CHECK_STAGE = 8;

  locate_t locate_q[1:MERGE_STAGE];
  locate_t locate_next;
  view_t view_q[READ_STAGE:WINDOW];

  // Follow allocations and frees of the pair until its row is read
  // verilator lint_off UNUSEDSIGNAL
  function automatic locate_t locate_step(input locate_t state, input capture_t match);
    locate_step = state;
    if (ledger_event.exec_position && match.exec_pair) begin
      locate_step.seen   = 1'b1;
      locate_step.exists = !ledger_event.exec_free;
      locate_step.index  = ledger_event.exec_index;
    end
    if (ledger_event.order_position && match.order_pair) begin
      locate_step.seen   = 1'b1;
      locate_step.exists = 1'b1;
      locate_step.index  = ledger_event.order_index;
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Take the values written by the slot at L, execution lane first
  function automatic view_t view_step(input view_t state, input capture_t match);
    view_step = state;
    if (ledger_event.exec_account && match.exec_account) begin
      view_step.account_exec_known = 1'b1;
      view_step.account_exec = ledger_event.account_exec;
    end
    if (ledger_event.exec_position && match.exec_pair) begin
      view_step.position_exec_known = 1'b1;
      view_step.position_exec = ledger_event.position_exec;
      view_step.exists_known = 1'b1;
      view_step.exists = !ledger_event.exec_free;
      if (ledger_event.exec_free) begin
        view_step.position_order_known = 1'b1;
        view_step.order_valid = 1'b0;
        view_step.position_order = '0;
      end
    end
    if (ledger_event.order_account && match.order_account) begin
      view_step.account_order_known = 1'b1;
      view_step.account_order = ledger_event.account_order;
    end
    if (ledger_event.order_position && match.order_pair) begin
      view_step.position_order_known = 1'b1;
      view_step.order_valid = 1'b1;
      view_step.position_order = ledger_event.position_order;
      view_step.exists_known = 1'b1;
      view_step.exists = 1'b1;
    end
  endfunction

  // Merge the lookup result at stage 3, the index that the ledger reads ahead
  always_comb begin
    locate_t merged;
    merged = locate_q[READ_STAGE-1];
    if (!merged.seen) begin
      merged.exists = lookup_hit;
      merged.index  = lookup_index;
    end
    locate_next = locate_step(merged, capture[READ_STAGE-1]);
  end

  // Locate the pair over stages 0 to 3
  always_ff @(posedge clk) begin
    locate_t start;
    start = '0;
    locate_q[1] <= locate_step(start, capture[0]);
    locate_q[2] <= locate_step(locate_q[1], capture[1]);
    locate_q[3] <= locate_step(locate_q[2], capture[2]);
    locate_q[READ_STAGE] <= locate_next;

    // Hold the index read at stage 4 until the row merges
    for (int stage = READ_STAGE + 1; stage <= MERGE_STAGE; stage++) begin
      locate_q[stage] <= locate_q[stage-1];
    end
  end

  // Events from here on reach the row after the read
  always_comb begin
    view_t merged;
    merged = view_q[MERGE_STAGE];
    if (!merged.account_order_known) begin
      merged.account_order = row_valid ? account_order_row : '0;
    end
    if (!merged.account_exec_known) begin
      merged.account_exec = row_valid ? account_exec_row : '0;
    end
    if (!merged.exists_known) begin
      merged.exists = locate_q[MERGE_STAGE].exists;
    end
    if (!merged.position_exec_known) begin
      merged.position_exec = (row_valid && locate_q[MERGE_STAGE].exists) ? position_exec_row.value : '0;
    end
    if (!merged.position_order_known) begin
      merged.order_valid = row_valid && locate_q[MERGE_STAGE].exists
          && (position_order_row.tag == position_exec_row.tag);
      merged.position_order = merged.order_valid ? position_order_row.value : '0;
    end
    merged.account_order_known = 1'b1;
    merged.account_exec_known = 1'b1;
    merged.exists_known = 1'b1;
    merged.position_order_known = 1'b1;
    merged.position_exec_known = 1'b1;
    view_merged = merged;
  end

  // Writes from stage 3 on miss the read, so they are held as values until the merge
  always_ff @(posedge clk) begin
    view_q[READ_STAGE] <= view_step('0, capture[READ_STAGE-1]);
    for (int stage = READ_STAGE + 1; stage <= MERGE_STAGE; stage++) begin
      view_q[stage] <= view_step(view_q[stage-1], capture[stage-1]);
    end
    view_q[MERGE_STAGE+1] <= view_step(view_merged, capture[MERGE_STAGE]);
    for (int stage = MERGE_STAGE + 2; stage <= WINDOW; stage++) begin
      view_q[stage] <= view_step(view_q[stage-1], capture[stage-1]);
    end
  end

  assign locate_ahead = locate_next;
  assign view_check   = view_q[CHECK_STAGE];
  assign view_ledger  = view_q[WINDOW];

endmodule
