// Audit FIFO, two records a cycle

module szp_audit_fifo #(
    parameter int unsigned RECORD_W = 512,
    parameter int unsigned BANK_DEPTH = 56,
    parameter int unsigned COMMIT_DEPTH = 16,
    parameter int unsigned HIGH_WATER = 80,
    parameter int unsigned COMMIT_W = 160,
    parameter logic [RECORD_W-1:0] COMMIT_FILL = '0,
    parameter int unsigned SEQUENCE_LSB = 96,
    parameter int unsigned SEQUENCE_W = 32,
    parameter bit BANK_RAM = (BANK_DEPTH * RECORD_W > 4096),
    localparam int unsigned KEEP_W = (RECORD_W >= 8) ? RECORD_W / 8 : 1,
    localparam int unsigned WAITING_W = $clog2(COMMIT_DEPTH + 1)
) (
    input logic clk,
    input logic rst,

    input logic [1:0]               record_count,
    input logic [1:0][RECORD_W-1:0] record,

    input logic                commit,
    input logic [COMMIT_W-1:0] commit_fields,

    output logic hold,
    output logic commit_full,

    output logic                  m_aud_tvalid,
    input  logic                  m_aud_tready,
    output logic [2*RECORD_W-1:0] m_aud_tdata,
    output logic [  2*KEEP_W-1:0] m_aud_tkeep,
    output logic                  m_aud_tlast
);

  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(2 * BANK_DEPTH + 5);
  localparam int unsigned QUEUE_ADDR_W = (COMMIT_DEPTH > 1) ? $clog2(COMMIT_DEPTH) : 1;
  localparam logic [QUEUE_ADDR_W-1:0] QUEUE_LAST = QUEUE_ADDR_W'(COMMIT_DEPTH - 1);

  typedef logic [FIFO_COUNT_W-1:0] ahead_t;
  typedef logic [QUEUE_ADDR_W-1:0] queue_addr_t;

  // Slot records on their way into the banks
  logic      [       1:0]                     push_count;
  logic      [       1:0][      RECORD_W-1:0] push_record;
  ahead_t                                     slots_held;
  ahead_t                                     slots_held_next;

  // Banks
  logic                                       write_bank;
  logic                                       read_bank;
  logic      [       1:0]                     bank_push;
  logic      [       1:0][      RECORD_W-1:0] bank_push_data;
  logic      [       1:0]                     bank_pop;
  // The high-water hold keeps pushes off a full bank, which its checker confirms
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [       1:0]                     bank_full;
  logic      [       1:0]                     bank_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [       1:0][      RECORD_W-1:0] bank_pop_data;
  logic      [       1:0]                     bank_empty;
  logic      [       1:0][  BANK_COUNT_W-1:0] bank_count;
  logic      [FIFO_COUNT_W-1:0]               slot_load;

  // Commit queue
  logic                                       commit_staged;
  logic      [  COMMIT_W-1:0]                 commit_staged_fields;
  logic      [  COMMIT_W-1:0]                 entry_fields            [COMMIT_DEPTH];
  ahead_t                                     entry_ahead             [COMMIT_DEPTH];
  logic      [COMMIT_DEPTH-1:0]               entry_valid;
  logic      [COMMIT_DEPTH-1:0]               entry_placed;
  queue_addr_t                                queue_head;
  queue_addr_t                                queue_next;
  queue_addr_t                                queue_tail;
  logic                                       place;
  logic      [ WAITING_W-1:0]                 waiting;
  logic      [ WAITING_W-1:0]                 waiting_next;

  // Beat assembly
  logic      [SEQUENCE_W-1:0]                 out_sequence;
  logic                                       beat_load;
  logic                                       slot_head;
  logic                                       slot_next;
  logic                                       commit_now;
  logic                                       commit_after;
  logic                                       second_commit_now;
  logic                                       first_valid;
  logic                                       second_valid;
  logic                                       second_is_commit;
  logic      [       1:0]                     slot_pops;
  logic      [       1:0]                     commit_pops;
  logic      [  RECORD_W-1:0]                 head_commit_record;
  logic      [  RECORD_W-1:0]                 next_commit_record;
  logic      [       1:0][      RECORD_W-1:0] load_record;
  logic                                       beat_valid;
  logic                                       beat_pair;
  logic      [       1:0]                     beat_commits;
  logic      [       1:0][      RECORD_W-1:0] beat_record;

  // Register the slot records for the banks, and count those not yet taken for a beat
  assign slots_held_next = slots_held + FIFO_COUNT_W'(record_count) - FIFO_COUNT_W'(slot_pops);

  always_ff @(posedge clk) begin
    if (rst) begin
      push_count <= '0;
      slots_held <= '0;
    end else begin
      push_count <= record_count;
      slots_held <= slots_held_next;
    end
  end

  always_ff @(posedge clk) begin
    push_record <= record;
  end

  // Record k of the slot records lives in bank k mod 2
  always_comb begin
    bank_push = '0;
    bank_push_data[0] = write_bank ? push_record[1] : push_record[0];
    bank_push_data[1] = write_bank ? push_record[0] : push_record[1];
    if (push_count != 2'd0) bank_push[write_bank] = 1'b1;
    if (push_count == 2'd2) bank_push[!write_bank] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      write_bank <= 1'b0;
    end else if (push_count == 2'd1) begin
      write_bank <= !write_bank;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    szp_fifo #(
        .DEPTH  (BANK_DEPTH),
        .WIDTH  (RECORD_W),
        .USE_RAM(BANK_RAM)
    ) u_bank (
        .clk              (clk),
        .rst              (rst),
        .push             (bank_push[bank]),
        .push_data        (bank_push_data[bank]),
        .full             (bank_full[bank]),
        .pop              (bank_pop[bank]),
        .pop_data         (bank_pop_data[bank]),
        .empty            (bank_empty[bank]),
        .count            (bank_count[bank]),
        .almost_full_level('0),
        .almost_full      (bank_almost_full[bank])
    );
  end

  // Hold ingress on the slot records stored, arriving and just formed
  assign slot_load = FIFO_COUNT_W'(bank_count[0]) + FIFO_COUNT_W'(bank_count[1])
      + FIFO_COUNT_W'(push_count) + FIFO_COUNT_W'(record_count);

  always_ff @(posedge clk) begin
    if (rst) hold <= 1'b0;
    else hold <= 32'(slot_load) >= HIGH_WATER;
  end

  // Stage the commit fields of the write cycle
  always_ff @(posedge clk) begin
    if (rst) commit_staged <= 1'b0;
    else commit_staged <= commit;
  end

  always_ff @(posedge clk) begin
    if (commit) commit_staged_fields <= commit_fields;
  end

  // A cycle with at most one slot record places every commit still unplaced
  // after that slot's records. Several commits can share one slot, because the
  // queue, not a FIFO write port, holds them. A placed commit counts the slot
  // records still ahead of it down to zero.
  assign place = record_count != 2'd2;

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid  <= '0;
      entry_placed <= '0;
      queue_tail   <= '0;
      queue_head   <= '0;
    end else begin
      for (int e = 0; e < COMMIT_DEPTH; e++) begin
        if (entry_valid[e] && !entry_placed[e] && place) entry_placed[e] <= 1'b1;
      end
      if (commit_pops != 2'd0) begin
        entry_valid[queue_head] <= 1'b0;
        entry_placed[queue_head] <= 1'b0;
      end
      if (commit_pops == 2'd2) begin
        entry_valid[queue_next] <= 1'b0;
        entry_placed[queue_next] <= 1'b0;
      end
      if (commit_staged) begin
        entry_valid[queue_tail] <= 1'b1;
        entry_placed[queue_tail] <= place;
        queue_tail <= (queue_tail == QUEUE_LAST) ? '0 : queue_tail + 1'b1;
      end
      if (commit_pops == 2'd1) begin
        queue_head <= queue_next;
      end else if (commit_pops == 2'd2) begin
        queue_head <= (queue_next == QUEUE_LAST) ? '0 : queue_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < COMMIT_DEPTH; e++) begin
      if (entry_placed[e]) entry_ahead[e] <= entry_ahead[e] - FIFO_COUNT_W'(slot_pops);
      else entry_ahead[e] <= slots_held_next;
    end
    if (commit_staged) entry_fields[queue_tail] <= commit_staged_fields;
  end

  assign queue_next = (queue_head == QUEUE_LAST) ? '0 : queue_head + 1'b1;

  // Count commit records from the write to the beat that carries them
  always_comb begin
    waiting_next = waiting + WAITING_W'(commit);
    if (m_aud_tvalid && m_aud_tready) waiting_next = waiting_next - WAITING_W'(beat_commits);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting     <= '0;
      commit_full <= 1'b0;
    end else begin
      waiting     <= waiting_next;
      commit_full <= 32'(waiting_next) >= COMMIT_DEPTH;
    end
  end

  // Pick the next records in stream order. A commit is due once every slot
  // record ahead of it has been taken.
  assign beat_load = !beat_valid || m_aud_tready;
  assign slot_head = !bank_empty[read_bank];
  assign slot_next = !bank_empty[!read_bank];
  assign commit_now = entry_valid[queue_head] && entry_placed[queue_head]
      && entry_ahead[queue_head] == '0;
  assign commit_after = entry_valid[queue_head] && entry_placed[queue_head]
      && entry_ahead[queue_head] == FIFO_COUNT_W'(1);
  assign second_commit_now = entry_valid[queue_next] && entry_placed[queue_next]
      && entry_ahead[queue_next] == '0;

  always_comb begin
    first_valid = commit_now || slot_head;
    if (commit_now) begin
      second_is_commit = second_commit_now;
      second_valid = second_commit_now || slot_head;
    end else begin
      second_is_commit = commit_after;
      second_valid = slot_head && (commit_after || slot_next);
    end
    slot_pops = '0;
    commit_pops = '0;
    if (beat_load && first_valid) begin
      slot_pops = 2'(!commit_now) + 2'(second_valid && !second_is_commit);
      commit_pops = 2'(commit_now) + 2'(second_valid && second_is_commit);
    end
  end

  always_comb begin
    bank_pop = '0;
    if (slot_pops != 2'd0) bank_pop[read_bank] = 1'b1;
    if (slot_pops == 2'd2) bank_pop[!read_bank] = 1'b1;
  end

  // Form commit records and number the beat's records
  always_comb begin
    head_commit_record = COMMIT_FILL;
    head_commit_record[COMMIT_W-1:0] = entry_fields[queue_head];
    next_commit_record = COMMIT_FILL;
    next_commit_record[COMMIT_W-1:0] = entry_fields[queue_next];

    if (commit_now) load_record[0] = head_commit_record;
    else load_record[0] = bank_pop_data[read_bank];
    if (!second_valid) load_record[1] = '0;
    else if (commit_now && second_commit_now) load_record[1] = next_commit_record;
    else if (commit_now) load_record[1] = bank_pop_data[read_bank];
    else if (commit_after) load_record[1] = head_commit_record;
    else load_record[1] = bank_pop_data[!read_bank];

    load_record[0][SEQUENCE_LSB+:SEQUENCE_W] = out_sequence;
    if (second_valid) load_record[1][SEQUENCE_LSB+:SEQUENCE_W] = out_sequence + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_bank    <= 1'b0;
      out_sequence <= '0;
      beat_valid   <= 1'b0;
      beat_pair    <= 1'b0;
      beat_commits <= '0;
    end else begin
      if (slot_pops == 2'd1) read_bank <= !read_bank;
      if (beat_load) begin
        beat_valid   <= first_valid;
        beat_pair    <= first_valid && second_valid;
        beat_commits <= commit_pops;
        if (first_valid) out_sequence <= out_sequence + SEQUENCE_W'(2'd1 + 2'(second_valid));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load && first_valid) beat_record <= load_record;
  end

  // Drive the stream
  assign m_aud_tvalid = beat_valid;
  assign m_aud_tdata  = {beat_record[1], beat_record[0]};
  assign m_aud_tkeep  = {{KEEP_W{beat_pair}}, {KEEP_W{1'b1}}};
  assign m_aud_tlast  = 1'b1;

endmodule
