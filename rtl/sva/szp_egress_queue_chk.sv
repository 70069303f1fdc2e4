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
    input logic               m_tlast,
    input logic [STAMP_W-1:0] cycle,
    input order_rec_t         push_rec,
    input logic [STAMP_W-1:0] push_launch,
    input order_rec_t         insert_rec,
    input logic               started
);

  // Reference queue: records in the order they must leave, a gate cancel ahead of every
  // record not yet started
  typedef struct {
    order_rec_t         rec;
    logic [STAMP_W-1:0] launch;
    bit                 cancel;
  } entry_t;

  entry_t reference[$];
  bit head_sending;
  int head_beat;
  bit stalled;
  bit pop_done;
  bit wrong_beat;
  bit wrong_start;
  bit wrong_count;
  bit early;
  bit late;

  // Compare the stream with the reference queue, then move the queue on
  always_ff @(posedge clk) begin
    if (rst) begin
      reference.delete();
      head_sending <= 1'b0;
      head_beat <= 0;
      stalled <= 1'b0;
      pop_done <= 1'b0;
      wrong_beat <= 1'b0;
      wrong_start <= 1'b0;
      wrong_count <= 1'b0;
      early <= 1'b0;
      late <= 1'b0;
    end else begin
      automatic bit head_done = m_tvalid && m_tready && m_tlast;
      automatic bit stall_now = stalled || (m_tvalid && !m_tready);
      automatic int place;
      automatic entry_t entry;
      automatic logic [RECORD_W-1:0] head_bits;

      // Check the beat, the start and the count against the queue as it stands
      wrong_beat <= 1'b0;
      if (m_tvalid) begin
        if (!head_sending || reference.size() == 0) begin
          wrong_beat <= 1'b1;
        end else begin
          head_bits = reference[0].rec;
          if (m_tdata !== head_bits[BEAT_W*head_beat+:BEAT_W]
              || m_tlast !== (head_beat == RECORD_BEATS - 1)) begin
            wrong_beat <= 1'b1;
          end
        end
      end
      wrong_start <= started && (reference.size() == 0 || (head_sending && !head_done));
      wrong_count <= int'(count) != reference.size() - int'(pop_done);
      early <= 1'b0;
      late <= 1'b0;
      if (reference.size() != 0 && !head_sending && !reference[0].cancel) begin
        early <= started && !stall_now && reference[0].launch != cycle + 1'b1;
        late <= !started && !stall_now && reference[0].launch == cycle + 1'b1;
      end

      // The head leaves with its last beat
      if (head_done) void'(reference.pop_front());
      if (started) head_sending <= 1'b1;
      else if (head_done) head_sending <= 1'b0;
      if (head_done) head_beat <= 0;
      else if (m_tvalid && m_tready) head_beat <= head_beat + 1;
      if (head_done) pop_done <= 1'b0;
      else if (pop) pop_done <= 1'b1;

      // A gate cancel goes ahead of every record not yet started
      if (insert) begin
        place = (head_sending && !head_done) ? 1 : 0;
        entry.rec = insert_rec;
        entry.launch = '0;
        entry.cancel = 1'b1;
        reference.insert(place, entry);
      end
      if (push) begin
        entry.rec = push_rec;
        entry.launch = push_launch;
        entry.cancel = 1'b0;
        reference.push_back(entry);
      end

      // A stall excuses lateness until the queue is empty again
      if (m_tvalid && !m_tready) stalled <= 1'b1;
      else if (reference.size() == 0) stalled <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (rst) !wrong_beat)
  else $error("szp_egress_queue_chk: beat not from the head of the queue in order");

  assert property (@(posedge clk) disable iff (rst) !wrong_start)
  else $error("szp_egress_queue_chk: record started while the head was still sending or none waited");

  assert property (@(posedge clk) disable iff (rst) !wrong_count)
  else $error("szp_egress_queue_chk: count differs from the records not yet sent");

  assert property (@(posedge clk) disable iff (rst) !early && !late)
  else $error("szp_egress_queue_chk: record started %s its launch without a stall", early ? "before" : "after");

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
    .m_tlast   (m_tlast),
    .cycle     (cycle),
    .push_rec  (push_rec),
    .push_launch(push_launch),
    .insert_rec(insert_rec),
    .started   (started)
);
