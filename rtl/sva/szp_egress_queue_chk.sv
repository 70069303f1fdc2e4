// Egress queue checks

module szp_egress_queue_chk
  import szp_pkg::*;
#(
    parameter  int unsigned DEPTH   = 5,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic               clk,
    input logic               rst,
    input logic               push,
    input logic               insert,
    input logic               pop,
    input logic               mark,
    input logic               sending,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] due_count,
    input logic [INDEX_W-1:0] read_index,
    input logic [INDEX_W-1:0] due_index,
    input logic               m_tvalid,
    input logic               m_tready,
    input logic [ BEAT_W-1:0] m_tdata,
    input logic               m_tlast
);

  // Check occupancy
  assert property (@(posedge clk) disable iff (rst)
      32'(count) + 32'(push) + 32'(insert) - 32'(pop) <= DEPTH)
  else $error("szp_egress_queue_chk: buffer overflow at count %0d", count);

  assert property (@(posedge clk) disable iff (rst) pop |-> count != '0)
  else $error("szp_egress_queue_chk: pop from an empty buffer");

  assert property (@(posedge clk) disable iff (rst) due_count <= count)
  else $error("szp_egress_queue_chk: more due records than records");

  assert property (@(posedge clk) disable iff (rst) due_count == '0 |-> due_index == read_index)
  else $error("szp_egress_queue_chk: due pointer apart from the head with nothing due");

  // Check that a gate cancel only enters a queue that is idle or loading its last due beat
  assert property (@(posedge clk) disable iff (rst)
      insert |-> (sending ? pop && due_count == 1 : due_count == '0) && !mark)
  else $error("szp_egress_queue_chk: gate cancel inserted while the queue was busy");

  // Check the stream handshake
  assert property (@(posedge clk) disable iff (rst) m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tlast
  ))
  else $error("szp_egress_queue_chk: stream beat changed while stalled");

endmodule

bind szp_egress_queue szp_egress_queue_chk #(
    .DEPTH(DEPTH)
) u_egress_queue_chk (
    .clk       (clk),
    .rst       (rst),
    .push      (push),
    .insert    (insert),
    .pop       (pop),
    .mark      (mark),
    .sending   (sending),
    .count     (count),
    .due_count (due_count),
    .read_index(read_index),
    .due_index (due_index),
    .m_tvalid  (m_tvalid),
    .m_tready  (m_tready),
    .m_tdata   (m_tdata),
    .m_tlast   (m_tlast)
);
