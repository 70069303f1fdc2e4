// Framed record hand-off

interface szp_rec_if #(
    parameter int unsigned WIDTH = szp_pkg::RECORD_W
) (
    input logic clk
);
  import szp_pkg::*;

  logic valid;
  logic [WIDTH-1:0] rec;
  reason_e reason;
  logic [STAMP_W-1:0] launch;
  logic [EPOCH_W-1:0] epoch;

  // The last beat of the record held in rec can be taken in this cycle
  logic ahead;

  // Keep tready low on a beat that would complete a record
  logic last_beat_hold;

  modport framer(output valid, output rec, output reason, output launch, output epoch,
                 output ahead, input last_beat_hold);
  modport issue(input valid, input rec, input reason, input launch, input epoch, input ahead,
                output last_beat_hold);
endinterface
