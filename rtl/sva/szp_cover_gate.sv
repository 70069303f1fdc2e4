// Gate cover points

module szp_cover_gate
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4
) (
    input logic                          clk,
    input logic                          rst,
    input logic [      NUM_SESSIONS-1:0] s_ord_tvalid,
    input logic [      NUM_SESSIONS-1:0] s_ord_tready,
    input logic [      NUM_SESSIONS-1:0] s_ord_tlast,
    input logic [      NUM_SESSIONS-1:0] m_ord_tvalid,
    input logic [      NUM_SESSIONS-1:0] m_ord_tready,
    input logic [      NUM_SESSIONS-1:0] m_rsp_tvalid,
    input logic [      NUM_SESSIONS-1:0] m_rsp_tready,
    input logic                          m_aud_tvalid,
    input logic                          m_aud_tready,
    input logic                          handoff_valid,
    input logic                          handoff_accept,
    input logic [          REASON_W-1:0] reason,
    input logic [         ANOMALY_W-1:0] anomaly,
    input logic                          commit,
    input logic                          audit_hold,
    input logic                          kill_global,
    input logic [      NUM_SESSIONS-1:0] kill_session,
    input logic                          kill_account_command,
    input logic                          kill_account_kill,
    input logic [      NUM_SESSIONS-1:0] kill_disconnect
);

  localparam int unsigned BEAT_COUNT_W = $clog2(RECORD_BEATS + 1);

  logic [NUM_SESSIONS-1:0][BEAT_COUNT_W-1:0] beat;
  logic [NUM_SESSIONS-1:0] fourth_beat;
  logic kill_global_q;
  logic [NUM_SESSIONS-1:0] kill_session_q;
  logic reject;

  // Count the beats of each session's record
  always_ff @(posedge clk) begin
    if (rst) begin
      beat <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (s_ord_tvalid[s] && s_ord_tready[s]) begin
          beat[s] <= s_ord_tlast[s] ? '0 : beat[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      fourth_beat[s] = s_ord_tvalid[s] && s_ord_tready[s] && beat[s] == BEAT_COUNT_W'(3);
    end
  end

  // Keep the kill states for their rising edges
  always_ff @(posedge clk) begin
    if (rst) begin
      kill_global_q  <= 1'b0;
      kill_session_q <= '0;
    end else begin
      kill_global_q  <= kill_global;
      kill_session_q <= kill_session;
    end
  end

  // Corner case of the commit boundary
  c_commit_fourth_beat :
  cover property (@(posedge clk) disable iff (rst) commit && (|fourth_beat));

  // Kill targets
  c_kill_global :
  cover property (@(posedge clk) disable iff (rst) kill_global && !kill_global_q);
  c_kill_session :
  cover property (@(posedge clk) disable iff (rst) |(kill_session & ~kill_session_q));
  c_kill_account :
  cover property (@(posedge clk) disable iff (rst) kill_account_command && kill_account_kill);
  c_kill_disconnect :
  cover property (@(posedge clk) disable iff (rst) |kill_disconnect);

  // Audit hold and backpressure on every output
  c_audit_hold : cover property (@(posedge clk) disable iff (rst) audit_hold);
  c_m_ord_backpressure :
  cover property (@(posedge clk) disable iff (rst) |(m_ord_tvalid & ~m_ord_tready));
  c_m_rsp_backpressure :
  cover property (@(posedge clk) disable iff (rst) |(m_rsp_tvalid & ~m_rsp_tready));
  c_m_aud_backpressure :
  cover property (@(posedge clk) disable iff (rst) m_aud_tvalid && !m_aud_tready);

  // Anomaly flags
  c_anomaly_malformed :
  cover property (@(posedge clk) disable iff (rst) anomaly[ANOMALY_MALFORMED]);
  c_anomaly_unknown : cover property (@(posedge clk) disable iff (rst) anomaly[ANOMALY_UNKNOWN]);
  c_anomaly_late_fill :
  cover property (@(posedge clk) disable iff (rst) anomaly[ANOMALY_LATE_FILL]);
  c_anomaly_overfill :
  cover property (@(posedge clk) disable iff (rst) anomaly[ANOMALY_OVERFILL]);
  c_anomaly_unattributed :
  cover property (@(posedge clk) disable iff (rst) anomaly[ANOMALY_UNATTRIBUTED]);
  c_anomaly_unexpected :
  cover property (@(posedge clk) disable iff (rst) anomaly[ANOMALY_UNEXPECTED]);
  c_anomaly_position_full :
  cover property (@(posedge clk) disable iff (rst) anomaly[ANOMALY_POSITION_FULL]);

  // Reject reasons, one per rejected record handed to egress
  assign reject = handoff_valid && !handoff_accept;

  c_reject_malformed_length :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_MALFORMED_LENGTH);
  c_reject_malformed_keep :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_MALFORMED_KEEP);
  c_reject_unknown_type :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_UNKNOWN_TYPE);
  c_reject_wrong_session :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_WRONG_SESSION);
  c_reject_sequence_gap :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_SEQUENCE);
  c_reject_bad_field :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_BAD_FIELD);
  c_reject_unknown_account :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_UNKNOWN_ACCOUNT);
  c_reject_session_msg_rate :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_SESSION_MSG_RATE);
  c_reject_account_msg_rate :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_ACCOUNT_MSG_RATE);
  c_reject_killed :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_KILLED);
  c_reject_unknown_instrument :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_UNKNOWN_INSTRUMENT);
  c_reject_duplicate_coid :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_DUPLICATE_COID);
  c_reject_unknown_order :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_UNKNOWN_ORDER);
  c_reject_order_mismatch :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_ORDER_MISMATCH);
  c_reject_cancel_pending :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_CANCEL_PENDING);
  c_reject_replace_pending :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_REPLACE_PENDING);
  c_reject_qty_below_filled :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_QTY_BELOW_FILLED);
  c_reject_restricted :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_RESTRICTED);
  c_reject_halted :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_HALTED);
  c_reject_max_quantity :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_MAX_QUANTITY);
  c_reject_tick_size :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_TICK_SIZE);
  c_reject_no_reference :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_NO_REFERENCE);
  c_reject_stale_reference :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_STALE_REFERENCE);
  c_reject_price_collar :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_PRICE_COLLAR);
  c_reject_max_notional :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_MAX_NOTIONAL);
  c_reject_session_order_rate :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_SESSION_ORDER_RATE);
  c_reject_account_order_rate :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_ACCOUNT_ORDER_RATE);
  c_reject_open_buy_limit :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_OPEN_BUY_LIMIT);
  c_reject_open_sell_limit :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_OPEN_SELL_LIMIT);
  c_reject_net_long_limit :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_NET_LONG_LIMIT);
  c_reject_net_short_limit :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_NET_SHORT_LIMIT);
  c_reject_gross_limit :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_GROSS_LIMIT);
  c_reject_position_long_limit :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_POSITION_LONG_LIMIT);
  c_reject_position_short_limit :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_POSITION_SHORT_LIMIT);
  c_reject_capacity_orders :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_CAPACITY_ORDERS);
  c_reject_capacity_coid :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_CAPACITY_COID);
  c_reject_capacity_positions :
  cover property (@(posedge clk) disable iff (rst) reject && reason == REASON_CAPACITY_POSITIONS);

endmodule

bind szp_gate szp_cover_gate #(
    .NUM_SESSIONS(NUM_SESSIONS)
) u_cover_gate (
    .clk                 (clk),
    .rst                 (rst),
    .s_ord_tvalid        (s_ord_tvalid),
    .s_ord_tready        (s_ord_tready),
    .s_ord_tlast         (s_ord_tlast),
    .m_ord_tvalid        (m_ord_tvalid),
    .m_ord_tready        (m_ord_tready),
    .m_rsp_tvalid        (m_rsp_tvalid),
    .m_rsp_tready        (m_rsp_tready),
    .m_aud_tvalid        (m_aud_tvalid),
    .m_aud_tready        (m_aud_tready),
    .handoff_valid       (handoff.valid),
    .handoff_accept      (handoff.accept),
    .reason              (handoff.rec.reason),
    .anomaly             (anomaly),
    .commit              (commit_pulse),
    .audit_hold          (audit_hold),
    .kill_global         (kill_global_state),
    .kill_session        (kill_session_state),
    .kill_account_command(kill_account_command),
    .kill_account_kill   (kill_account_kill),
    .kill_disconnect     (kill_disconnect)
);
