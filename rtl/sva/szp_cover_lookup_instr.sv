// Instrument table cover points

module szp_cover_lookup_instr
  import szp_pkg::*;
#(
    parameter int unsigned KEY_W = INSTRUMENT_ID_W
) (
    input logic             clk,
    input logic             rst,
    input logic             look_valid,
    input logic [KEY_W-1:0] look_key,
    input logic             chain_idle,
    input logic             chain_evicting,
    input logic             chain_key_valid,
    input logic [KEY_W-1:0] chain_key,
    input logic             victim_valid,
    input logic [KEY_W-1:0] victim_key
);

  // The chain carries its key in the stash and displaces a victim on each swap
  c_lookup_during_eviction :
  cover property (@(posedge clk) disable iff (rst)
      look_valid && !chain_idle && chain_evicting
      && ((chain_key_valid && chain_key == look_key) || (victim_valid && victim_key == look_key)));

endmodule

bind szp_lookup_instr szp_cover_lookup_instr u_cover_lookup_instr (
    .clk            (clk),
    .rst            (rst),
    .look_valid     (look_valid),
    .look_key       (look_key),
    .chain_idle     (chain_idle),
    .chain_evicting (u_core.chain_steps != '0 || (u_core.move_valid && u_core.move_swap)),
    .chain_key_valid(u_core.stash_used[u_core.chain_sidx]),
    .chain_key      (u_core.stash_key[u_core.chain_sidx]),
    .victim_valid   (u_core.move_valid && u_core.move_swap),
    .victim_key     (u_core.victim_key)
);
