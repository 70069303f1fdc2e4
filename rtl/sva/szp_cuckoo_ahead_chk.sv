// Cuckoo table read-ahead checks

module szp_cuckoo_ahead_chk
  import szp_lookup_pkg::*;
#(
    parameter int unsigned KEY_W = 32,
    parameter int unsigned ROWS = 8192,
    parameter int unsigned LANES = 1,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic clk,
    input logic rst,
    input logic [LANES-1:0] lane_valid,
    input logic [LANES-1:0][KEY_W-1:0] look_key,
    input logic [LANES-1:0][WAYS-1:0][ROW_W-1:0] lane_rows,
    input logic [LANES-1:0] ahead_valid,
    input logic [LANES-1:0] other_granted,
    input logic chain_reading,
    input logic [$clog2(LANES+1)-1:0] chain_lane
);

  function automatic logic [WAYS-1:0][ROW_W-1:0] rows_of(input logic [KEY_W-1:0] key);
    rows_of[0] = ROW_W'(hash_way0(HASH_KEY_W'(key)));
    rows_of[1] = ROW_W'(hash_way1(HASH_KEY_W'(key)));
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // A lookup finds the port presented a cycle ahead with the rows of its own key
    assert property (@(posedge clk) disable iff (rst) !$past(rst) && lane_valid[lane]
        |-> ($past(ahead_valid[lane]) || other_granted[lane])
        && lane_rows[lane] == rows_of(look_key[lane]))
    else $error("szp_cuckoo_core: lane %0d looks up without its read presented ahead", lane);

    // The chain reads only a port that no key of the slot took
    assert property (@(posedge clk) disable iff (rst) chain_reading && 32'(chain_lane) == lane
        |-> !lane_valid[lane] && !$past(ahead_valid[lane]) && !other_granted[lane])
    else $error("szp_cuckoo_core: chain read shares lane %0d", lane);
  end

endmodule

bind szp_cuckoo_core szp_cuckoo_ahead_chk #(
    .KEY_W(KEY_W),
    .ROWS (ROWS),
    .LANES(LANES)
) u_ahead_chk (
    .clk          (clk),
    .rst          (rst),
    .lane_valid   (lane_valid),
    .look_key     (look_key),
    .lane_rows    (lane_rows),
    .ahead_valid  (ahead_valid),
    .other_granted(other_granted),
    .chain_reading(chain_reading),
    .chain_lane   (chain_lane)
);
