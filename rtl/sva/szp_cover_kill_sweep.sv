// Kill sweep cover points

module szp_cover_kill_sweep #(
    parameter int unsigned NUM_SESSIONS = 4
) (
    input logic                    clk,
    input logic                    rst,
    input logic [NUM_SESSIONS-1:0] buffer_full
);

  c_match_buffer_full : cover property (@(posedge clk) disable iff (rst) |buffer_full);

endmodule

bind szp_kill_sweep szp_cover_kill_sweep #(
    .NUM_SESSIONS(NUM_SESSIONS)
) u_cover_kill_sweep (
    .clk        (clk),
    .rst        (rst),
    .buffer_full(buffer_full)
);
