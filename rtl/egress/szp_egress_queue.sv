// Egress launch queue

module szp_egress_queue
  import szp_pkg::*;
#(
    parameter  int unsigned DEPTH   = 5,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic       [STAMP_W-1:0] cycle,
    input  logic                     push,
    input  order_rec_t               push_rec,
    input  logic       [STAMP_W-1:0] push_launch,
    input  logic                     insert,
    input  order_rec_t               insert_rec,
    output logic                     m_tvalid,
    input  logic                     m_tready,
    output logic       [ BEAT_W-1:0] m_tdata,
    output logic       [ KEEP_W-1:0] m_tkeep,
    output logic                     m_tlast,
    output logic       [COUNT_W-1:0] count,
    output logic                     busy,
    output logic                     started,
    output logic                     pop
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);
  localparam int unsigned BEAT_INDEX_W = $clog2(RECORD_BEATS);
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(RECORD_BEATS - 1);

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    return (index == LAST_INDEX) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [INDEX_W-1:0] previous_index(input logic [INDEX_W-1:0] index);
    return (index == '0) ? LAST_INDEX : index - 1'b1;
  endfunction

  logic [    RECORD_W-1:0] slot_rec     [DEPTH];
  logic [     STAMP_W-1:0] slot_launch  [DEPTH];

  logic [     INDEX_W-1:0] read_index;
  logic [     INDEX_W-1:0] write_index;
  logic [     INDEX_W-1:0] due_index;
  logic [     INDEX_W-1:0] insert_index;
  logic [     COUNT_W-1:0] due_count;
  logic                    sending;
  logic [BEAT_INDEX_W-1:0] beat;

  logic                    mark;
  logic                    head_due;
  logic                    output_free;
  logic                    start;
  logic                    advance;
  logic [BEAT_INDEX_W-1:0] load_beat;
  logic [    RECORD_W-1:0] head_rec;
  logic                    tvalid_q;

  // Mark the oldest waiting record due one cycle before its launch
  assign mark = (due_count != count) && (slot_launch[due_index] == cycle + 1'b1);
  assign head_due = (due_count != '0) || mark;

  // Load the output register beat by beat
  assign output_free = !tvalid_q || m_tready;
  assign advance = output_free && sending;
  assign start = output_free && !sending && head_due;
  assign pop = advance && (beat == LAST_BEAT - 1'b1);
  assign started = start;
  assign load_beat = start ? '0 : beat + 1'b1;
  assign head_rec = slot_rec[read_index];

  // Free the output for a gate cancel from the cycle that loads the last beat, so that gate
  // cancels can follow each other every RECORD_BEATS cycles.
  assign busy = (sending && !pop) || (due_count != COUNT_W'(pop));

  always_ff @(posedge clk) begin
    if (rst) begin
      tvalid_q <= 1'b0;
      m_tlast  <= 1'b0;
      sending  <= 1'b0;
      beat     <= '0;
    end else if (start || advance) begin
      tvalid_q <= 1'b1;
      m_tlast  <= load_beat == LAST_BEAT;
      sending  <= !pop;
      beat     <= load_beat;
    end else if (output_free) begin
      tvalid_q <= 1'b0;
      m_tlast  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start || advance) begin
      m_tdata <= head_rec[BEAT_W*load_beat+:BEAT_W];
    end
  end

  assign m_tkeep = '1;

  // Drop tvalid in the first cycle of reset, because no port may offer a transfer in reset
  assign m_tvalid = tvalid_q && !rst;

  // Put a gate cancel ahead of the head, or in the slot of the record that leaves this cycle
  assign insert_index = pop ? read_index : previous_index(read_index);

  // Store records
  always_ff @(posedge clk) begin
    if (push) begin
      slot_rec[write_index]    <= push_rec;
      slot_launch[write_index] <= push_launch;
    end
    if (insert) begin
      slot_rec[insert_index] <= insert_rec;
    end
  end

  // Move the pointers
  always_ff @(posedge clk) begin
    if (rst) begin
      read_index  <= '0;
      write_index <= '0;
      due_index   <= '0;
      count       <= '0;
      due_count   <= '0;
    end else begin
      if (pop && !insert) begin
        read_index <= next_index(read_index);
      end else if (insert && !pop) begin
        read_index <= previous_index(read_index);
      end
      if (push) begin
        write_index <= next_index(write_index);
      end
      if (mark) begin
        due_index <= next_index(due_index);
      end
      count     <= count + COUNT_W'(push) + COUNT_W'(insert) - COUNT_W'(pop);
      due_count <= due_count + COUNT_W'(mark) + COUNT_W'(insert) - COUNT_W'(pop);
    end
  end

endmodule
