// Cuckoo table core checks

module szp_cuckoo_core_chk
  import szp_lookup_pkg::*;
#(
    parameter int unsigned KEY_W = 32,
    parameter int unsigned CAM_DEPTH = 4,
    parameter int unsigned ROWS = 8192
) (
    input logic clk,
    input logic rst,
    input logic init_valid,
    input target_t [1:0] insert_target,
    input logic [1:0][KEY_W-1:0] insert_key,
    input logic remove_valid,
    input logic remove_stash,
    input logic [SIDX_W-1:0] remove_sidx,
    input logic stash_remove_valid,
    input logic [SIDX_W-1:0] stash_remove_sidx,
    input logic [STASH_DEPTH-1:0] stash_used,
    input logic [STASH_DEPTH-1:0][KEY_W-1:0] stash_key,
    input logic move_valid,
    input logic move_way,
    input logic [1:0] move_pos,
    input logic [SIDX_W-1:0] move_sidx,
    input logic cam_add,
    input logic cam_free_found,
    input logic [CAM_DEPTH-1:0] cam_valid
);

  function automatic int unsigned writers(input int unsigned slot);
    writers = 0;
    for (int unsigned port = 0; port < 2; port++) begin
      if (insert_target[port].valid && !insert_target[port].stash && slot_of(
              insert_target[port].way, insert_target[port].pos
          ) == slot) begin
        writers++;
      end
    end
    if (move_valid && slot_of(move_way, move_pos) == slot) writers++;
  endfunction

  function automatic logic stash_unique();
    stash_unique = 1'b1;
    for (int unsigned first = 0; first < STASH_DEPTH; first++) begin
      for (int unsigned second = first + 1; second < STASH_DEPTH; second++) begin
        if (stash_used[first] && stash_used[second] && stash_key[first] == stash_key[second]) begin
          stash_unique = 1'b0;
        end
      end
    end
  endfunction

  // One committed write per RAM and cycle
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_port
    assert property (@(posedge clk) disable iff (rst) writers(slot) <= 1)
    else $error("szp_cuckoo_core: two writes to slot RAM %0d", slot);
  end

  // Inserts fill an empty stash entry or overwrite the same key
  for (genvar port = 0; port < 2; port++) begin : g_insert
    assert property (@(posedge clk) disable iff (rst)
        insert_target[port].valid && insert_target[port].stash
        |-> !stash_used[insert_target[port].sidx]
        || stash_key[insert_target[port].sidx] == insert_key[port]);
    assert property (@(posedge clk) disable iff (rst)
        insert_target[port].valid && !insert_target[port].stash
        |-> 32'(insert_target[port].row) < ROWS);
  end
  assert property (@(posedge clk) disable iff (rst)
      insert_target[0].valid && insert_target[1].valid
      |-> !target_same(
      insert_target[0], insert_target[1]
  ));

  // A key sits in the stash at most once
  assert property (@(posedge clk) disable iff (rst) stash_unique());

  // Moves and removals name used stash entries
  assert property (@(posedge clk) disable iff (rst) move_valid |-> stash_used[move_sidx]);
  assert property (@(posedge clk) disable iff (rst)
      stash_remove_valid |-> stash_used[stash_remove_sidx]);
  assert property (@(posedge clk) disable iff (rst)
      remove_valid && remove_stash |-> stash_used[remove_sidx]);

  // Parked removals never overflow
  assert property (@(posedge clk) disable iff (rst) cam_add |-> cam_free_found)
  else $error("szp_cuckoo_core: removal queue overflow");

  // Nothing but the sweep changes the table during the sweep
  assert property (@(posedge clk) disable iff (rst)
      init_valid |-> !insert_target[0].valid && !insert_target[1].valid && !remove_valid
      && !move_valid && cam_valid == '0);

endmodule

bind szp_cuckoo_core szp_cuckoo_core_chk #(
    .KEY_W(KEY_W),
    .CAM_DEPTH(CAM_DEPTH),
    .ROWS(ROWS)
) u_cuckoo_core_chk (
    .clk               (clk),
    .rst               (rst),
    .init_valid        (init_valid),
    .insert_target     (insert_target),
    .insert_key        (insert_key),
    .remove_valid      (remove_target.valid),
    .remove_stash      (remove_target.stash),
    .remove_sidx       (remove_target.sidx),
    .stash_remove_valid(events.stash_remove.valid),
    .stash_remove_sidx (events.stash_remove.sidx),
    .stash_used        (stash_used),
    .stash_key         (stash_key),
    .move_valid        (move_valid),
    .move_way          (move_way),
    .move_pos          (move_pos),
    .move_sidx         (move_sidx),
    .cam_add           (cam_add),
    .cam_free_found    (cam_free_found),
    .cam_valid         (cam_valid)
);
