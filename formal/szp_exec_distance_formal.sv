// Candidate distance equivalence harness

module szp_exec_distance_formal
  import szp_pkg::*;
  import szp_order_pkg::*;
  import szp_order_lane_pkg::*;
(
    input exe_rec_t ex[1:EXEC_LAST],
    input logic [2:0] other_distance[1:EXEC_LAST],
    input order_fwd_t of[1:ORDER_LAST],
    input order_write_t order_write,
    input exec_write_t exec_write,
    input exec_half_t settled_row,
    input logic [NOTIONAL_W-1:0] fill_product
);

  // Clear the distance of a record without a candidate
  function automatic exe_rec_t masked(input exe_rec_t rec);
    exe_rec_t result;
    result = rec;
    if (!rec.candidate) result.candidate_distance = '0;
    return result;
  endfunction

  // View of the tree and of the mutant
  exe_rec_t view;
  exe_rec_t view_mutant;

  szp_exec_view u_view (
      .ex          (ex),
      .of          (of),
      .order_write (order_write),
      .exec_write  (exec_write),
      .settled_row (settled_row),
      .fill_product(fill_product),
      .view        (view)
  );

  szp_exec_view_mutant u_view_mutant (
      .ex          (ex),
      .of          (of),
      .order_write (order_write),
      .exec_write  (exec_write),
      .settled_row (settled_row),
      .fill_product(fill_product),
      .view        (view_mutant)
  );

  // Lane with any distance where no candidate was found
  exe_rec_t other[1:EXEC_LAST];

  always_comb begin
    for (int s = 1; s <= int'(EXEC_LAST); s++) begin
      other[s] = ex[s];
      if (!ex[s].candidate) other[s].candidate_distance = other_distance[s];
    end
  end

  // Readers of the distance
  exe_rec_t   to_stage6  [2];
  exe_rec_t   to_stage7  [2];
  exe_rec_t   to_stage8  [2];
  exec_half_t release_row[2];

  szp_exec_release u_release (
      .ex         (ex),
      .of         (of),
      .order_write(order_write),
      .exec_write (exec_write),
      .to_stage6  (to_stage6[0]),
      .to_stage7  (to_stage7[0]),
      .to_stage8  (to_stage8[0]),
      .settled_row(release_row[0])
  );

  szp_exec_release u_release_other (
      .ex         (other),
      .of         (of),
      .order_write(order_write),
      .exec_write (exec_write),
      .to_stage6  (to_stage6[1]),
      .to_stage7  (to_stage7[1]),
      .to_stage8  (to_stage8[1]),
      .settled_row(release_row[1])
  );

  // Properties
  always_comb begin
    assert (masked(view) == masked(view_mutant));
    assert (masked(to_stage6[0]) == masked(to_stage6[1]));
    assert (masked(to_stage7[0]) == masked(to_stage7[1]));
    assert (masked(to_stage8[0]) == masked(to_stage8[1]));
    assert (release_row[0] == release_row[1]);
  end

endmodule
