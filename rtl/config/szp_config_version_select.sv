// Limit entry version choice for an epoch

module szp_config_version_select
  import szp_pkg::*;
(
    input logic [EPOCH_W-1:0] tag_0,
    input logic [EPOCH_W-1:0] tag_1,
    input logic [EPOCH_W-1:0] epoch,
    output logic [1:0] select
);
  localparam int unsigned HALF_W = EPOCH_W / 2;

  // Compare 64-bit epochs as two halves settled side by side
  function automatic logic not_after(input logic [EPOCH_W-1:0] a, input logic [EPOCH_W-1:0] b);
    logic high_less, high_equal, low_not_greater;
    high_less = a[EPOCH_W-1:HALF_W] < b[EPOCH_W-1:HALF_W];
    high_equal = a[EPOCH_W-1:HALF_W] == b[EPOCH_W-1:HALF_W];
    low_not_greater = a[HALF_W-1:0] <= b[HALF_W-1:0];
    return high_less || (high_equal && low_not_greater);
  endfunction

  logic eligible_0, eligible_1, newer_1;

  // The newest version whose tag is not after the epoch applies
  assign eligible_0 = not_after(tag_0, epoch);
  assign eligible_1 = not_after(tag_1, epoch);
  assign newer_1 = !not_after(tag_1, tag_0);

  // Form each select from the compares on its own, so that neither waits for the other
  assign select[1] = eligible_1 && (!eligible_0 || newer_1);
  assign select[0] = !eligible_1 || (eligible_0 && !newer_1);
endmodule
