// Audit FIFO formal harness

module szp_audit_fifo_formal #(
    parameter int unsigned BANK_DEPTH = 18,
    parameter int unsigned COMMIT_DEPTH = 4,
    parameter int unsigned HIGH_WATER = 4,
    parameter int unsigned RECORD_W = 16,
    parameter int unsigned COMMIT_W = 4,
    parameter int unsigned SEQUENCE_LSB = 4,
    parameter int unsigned SEQUENCE_W = 8,
    localparam int unsigned KEEP_W = RECORD_W / 8
) (
    input logic clk,
    input logic rst,
    input logic [1:0] record_count,
    input logic [1:0][RECORD_W-1:0] record,
    input logic commit,
    input logic [COMMIT_W-1:0] commit_fields,
    input logic m_aud_tready
);
  // A record forms 12 to 15 cycles after it completed, and a gate cancel 11 cycles after its
  // slot, each from a cycle in which the hold was low
  localparam int unsigned FORM_FIRST = 11;
  localparam int unsigned FORM_LAST = 15;
  localparam logic [RECORD_W-1:0] COMMIT_FILL = RECORD_W'(1) << (RECORD_W - 1);
  localparam int unsigned UNPLACED_W = $clog2(COMMIT_DEPTH + 2);

  logic hold;
  logic commit_full;
  logic m_aud_tvalid;
  logic [2*RECORD_W-1:0] m_aud_tdata;
  logic [2*KEEP_W-1:0] m_aud_tkeep;
  logic m_aud_tlast;

  szp_audit_fifo #(
      .RECORD_W    (RECORD_W),
      .BANK_DEPTH  (BANK_DEPTH),
      .COMMIT_DEPTH(COMMIT_DEPTH),
      .HIGH_WATER  (HIGH_WATER),
      .COMMIT_W    (COMMIT_W),
      .COMMIT_FILL (COMMIT_FILL),
      .SEQUENCE_LSB(SEQUENCE_LSB),
      .SEQUENCE_W  (SEQUENCE_W),
      .BANK_RAM    (1'b1)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .record_count (record_count),
      .record       (record),
      .commit       (commit),
      .commit_fields(commit_fields),
      .hold         (hold),
      .commit_full  (commit_full),
      .m_aud_tvalid (m_aud_tvalid),
      .m_aud_tready (m_aud_tready),
      .m_aud_tdata  (m_aud_tdata),
      .m_aud_tkeep  (m_aud_tkeep),
      .m_aud_tlast  (m_aud_tlast)
  );

  // Start in reset, and reset only there
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Cycles in which the hold was low, newest first
  logic [FORM_LAST:1] open_history;
  logic may_form;

  always_ff @(posedge clk) begin
    if (rst) open_history <= '1;
    else open_history <= {open_history[FORM_LAST-1:1], !hold};
  end

  assign may_form = |open_history[FORM_LAST:FORM_FIRST];

  // Commit records not yet sent, as the beats carry them away
  logic [UNPLACED_W-1:0] waiting;
  logic beat_taken;

  assign beat_taken = m_aud_tvalid && m_aud_tready;

  always_ff @(posedge clk) begin
    if (rst) waiting <= '0;
    else waiting <= waiting + UNPLACED_W'(commit) - (beat_taken ? UNPLACED_W'(dut.beat_commits) : '0);
  end

  // Environment: records only while the hold rule lets them form, a commit only when the
  // limit is not reached, and a free sink
  always_comb begin
    assume (rst == !started);
    assume (record_count != 2'd3);
    if (!may_form) assume (record_count == 2'd0);
    if (commit_full) assume (!commit);
    if (rst) assume (record_count == 2'd0 && !commit);
  end

  // Properties
  always_comb begin
    if (started && !rst) begin
      // No bank takes a record while full, and the commit queue never overflows
      assert (!(dut.bank_push[0] && dut.bank_full[0]));
      assert (!(dut.bank_push[1] && dut.bank_full[1]));
      assert (!(dut.commit_staged && dut.entry_valid[dut.queue_tail]));
    end
  end

  // Invariants for the induction: bank balance, the load since the hold was last low, and
  // the commit queue against the commits not yet sent
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int unsigned LOAD_W = $clog2(2 * BANK_DEPTH + 5);
  localparam int unsigned QUEUE_ADDR_W = (COMMIT_DEPTH > 1) ? $clog2(COMMIT_DEPTH) : 1;

  logic [LOAD_W-1:0] load_before;
  logic [LOAD_W-1:0] held;
  logic [UNPLACED_W-1:0] queued;
  logic [UNPLACED_W-1:0] sent_waiting;

  always_ff @(posedge clk) begin
    if (rst) load_before <= '0;
    else load_before <= dut.slot_load;
  end

  always_comb begin
    held = LOAD_W'(32'(dut.bank_count[0]) + 32'(dut.bank_count[1]) + 32'(dut.push_count));
    queued = '0;
    for (int e = 0; e < int'(COMMIT_DEPTH); e++) queued += UNPLACED_W'(dut.entry_valid[e]);
    sent_waiting = queued + UNPLACED_W'(dut.commit_staged)
        + (dut.beat_valid ? UNPLACED_W'(dut.beat_commits) : '0);
    if (started && !rst) begin
      // Each bank counts its entries and flags full from the count
      for (int b = 0; b < 2; b++) begin
        assert (32'(dut.bank_count[b]) <= BANK_DEPTH);
        assert (dut.bank_full[b] == (32'(dut.bank_count[b]) == BANK_DEPTH));
      end
      assert (32'(dut.bank_count[0]) == 32'(dut.g_bank[0].u_bank.g_ram.stored)
              + 32'(dut.g_bank[0].u_bank.g_ram.read_pending)
              + 32'(dut.g_bank[0].u_bank.g_ram.staged));
      assert (32'(dut.bank_count[1]) == 32'(dut.g_bank[1].u_bank.g_ram.stored)
              + 32'(dut.g_bank[1].u_bank.g_ram.read_pending)
              + 32'(dut.g_bank[1].u_bank.g_ram.staged));
      assert (dut.g_bank[0].u_bank.g_ram.staged <= 2'd2);
      assert (dut.g_bank[1].u_bank.g_ram.staged <= 2'd2);
      assert (32'(dut.bank_count[0]) == 32'(dut.bank_count[1]) + 32'(dut.write_bank)
              - 32'(dut.read_bank));
      assert (dut.push_count != 2'd3);

      // The hold follows the load of the cycle before, and the load only grows by what forms
      assert (hold == (32'(load_before) >= HIGH_WATER));
      assert (held <= load_before);
      for (int i = 1; i <= int'(FORM_LAST); i++) begin
        if (open_history[i]) assert (32'(held) <= HIGH_WATER - 1 + 2 * i);
      end
      assert (32'(held) <= HIGH_WATER + 2 * FORM_LAST + 1);

      // Commit queue: a run of valid entries from the head, within the limit
      assert (waiting == sent_waiting);
      assert (32'(dut.waiting) == 32'(waiting));
      assert (32'(waiting) <= COMMIT_DEPTH);
      assert (commit_full == (32'(waiting) >= COMMIT_DEPTH));
      if (!dut.beat_valid) assert (dut.beat_commits == '0);
      for (int e = 0; e < int'(COMMIT_DEPTH); e++) begin
        assert (dut.entry_valid[e] == (((e + int'(COMMIT_DEPTH) - int'(dut.queue_head))
                                        % int'(COMMIT_DEPTH)) < int'(queued)));
      end
      if (32'(queued) < COMMIT_DEPTH) begin
        assert (32'(dut.queue_tail) == (32'(dut.queue_head) + 32'(queued)) % COMMIT_DEPTH);
      end else begin
        assert (dut.queue_tail == dut.queue_head);
      end
    end
  end

endmodule
