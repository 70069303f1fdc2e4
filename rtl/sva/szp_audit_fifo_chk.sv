// Audit FIFO checks

module szp_audit_fifo_chk #(
    parameter int unsigned RECORD_W = 512,
    parameter int unsigned COMMIT_DEPTH = 16,
    parameter int unsigned COMMIT_W = 160,
    parameter logic [RECORD_W-1:0] COMMIT_FILL = '0,
    parameter int unsigned SEQUENCE_LSB = 96,
    parameter int unsigned SEQUENCE_W = 32,
    localparam int unsigned KEEP_W = (RECORD_W >= 8) ? RECORD_W / 8 : 1
) (
    input logic                     clk,
    input logic                     rst,
    input logic [              1:0] record_count,
    input logic [1:0][RECORD_W-1:0] record,
    input logic                     commit,
    input logic [     COMMIT_W-1:0] commit_fields,
    input logic                     commit_full,
    input logic [COMMIT_DEPTH-1:0]  entry_valid,
    input logic                     commit_staged,
    input logic [$clog2(COMMIT_DEPTH > 1 ? COMMIT_DEPTH : 2)-1:0] queue_tail,
    input logic                     m_aud_tvalid,
    input logic                     m_aud_tready,
    input logic [2*RECORD_W-1:0]    m_aud_tdata,
    input logic [  2*KEEP_W-1:0]    m_aud_tkeep
);

  // Shadow stream: slot records as they form, commits once a slot leaves room
  logic [RECORD_W-1:0] stream[$];
  bit stream_commit[$];
  logic [RECORD_W-1:0] unplaced[$];
  logic [SEQUENCE_W-1:0] sent;
  int waiting;
  logic mismatch;
  logic [1:0] beat_records;

  assign beat_records = m_aud_tkeep[KEEP_W] ? 2'd2 : 2'd1;

  // Compare an accepted beat with the shadow stream before the stream moves on
  always_ff @(posedge clk) begin
    if (rst) begin
      stream.delete();
      stream_commit.delete();
      unplaced.delete();
      sent <= '0;
      waiting <= 0;
      mismatch <= 1'b0;
    end else begin
      automatic int leaving = 0;
      automatic logic wrong = 1'b0;
      if (m_aud_tvalid && m_aud_tready) begin
        for (int n = 0; n < int'(beat_records); n++) begin
          automatic logic [RECORD_W-1:0] want;
          if (stream.size() == 0) begin
            wrong = 1'b1;
          end else begin
            want = stream.pop_front();
            want[SEQUENCE_LSB+:SEQUENCE_W] = sent + SEQUENCE_W'(n);
            if (m_aud_tdata[n*RECORD_W+:RECORD_W] !== want) wrong = 1'b1;
            if (stream_commit.pop_front()) leaving++;
          end
        end
        sent <= sent + SEQUENCE_W'(beat_records);
      end
      mismatch <= wrong;

      for (int n = 0; n < int'(record_count) && n < 2; n++) begin
        stream.push_back(record[n]);
        stream_commit.push_back(1'b0);
      end
      if (record_count != 2'd2) begin
        while (unplaced.size() != 0) begin
          stream.push_back(unplaced.pop_front());
          stream_commit.push_back(1'b1);
        end
      end
      if (commit) begin
        automatic logic [RECORD_W-1:0] fill = COMMIT_FILL;
        fill[COMMIT_W-1:0] = commit_fields;
        unplaced.push_back(fill);
      end
      waiting <= waiting + int'(commit) - leaving;
    end
  end

  assert property (@(posedge clk) disable iff (rst) !mismatch)
  else $error("szp_audit_fifo_chk: a record before number %0d was lost, repeated or out of order", sent);

  // Check the commit limit and the queue
  assert property (@(posedge clk) disable iff (rst) commit |-> !commit_full)
  else $error("szp_audit_fifo_chk: commit written while %0d commit records wait", waiting);

  assert property (@(posedge clk) disable iff (rst) commit_full == (waiting >= int'(COMMIT_DEPTH)))
  else $error("szp_audit_fifo_chk: commit limit flag disagrees with %0d waiting", waiting);

  assert property (@(posedge clk) disable iff (rst) commit_staged |-> !entry_valid[queue_tail])
  else $error("szp_audit_fifo_chk: commit queue overflow");

endmodule

bind szp_audit_fifo szp_audit_fifo_chk #(
    .RECORD_W    (RECORD_W),
    .COMMIT_DEPTH(COMMIT_DEPTH),
    .COMMIT_W    (COMMIT_W),
    .COMMIT_FILL (COMMIT_FILL),
    .SEQUENCE_LSB(SEQUENCE_LSB),
    .SEQUENCE_W  (SEQUENCE_W)
) u_audit_fifo_chk (
    .clk          (clk),
    .rst          (rst),
    .record_count (record_count),
    .record       (record),
    .commit       (commit),
    .commit_fields(commit_fields),
    .commit_full  (commit_full),
    .entry_valid  (entry_valid),
    .commit_staged(commit_staged),
    .queue_tail   (queue_tail),
    .m_aud_tvalid (m_aud_tvalid),
    .m_aud_tready (m_aud_tready),
    .m_aud_tdata  (m_aud_tdata),
    .m_aud_tkeep  (m_aud_tkeep)
);
