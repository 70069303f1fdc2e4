// Slot issue broadcast at stage S

interface szp_slot_if (
    input logic clk
);
  import szp_pkg::*;

  logic slot_valid;
  logic [SESSION_W-1:0] session;

  logic ord_valid;
  order_rec_t ord;
  reason_e ord_reason;
  logic [STAMP_W-1:0] ord_launch;
  logic [EPOCH_W-1:0] ord_epoch;

  logic exe_valid;
  exec_rec_t exe;
  reason_e exe_reason;
  logic [STAMP_W-1:0] exe_launch;

  // Readback pseudo-record in a slot with no order
  logic rb_valid;
  logic [1:0] rb_table;
  logic [31:0] rb_index;
  logic [INSTRUMENT_ID_W-1:0] rb_key;

  // Keys of the next slot, for reads taken a cycle ahead. A client record that the framer may
  // still complete is shown, so a valid bit here can be set for a slot that stays empty.
  logic [SESSION_W-1:0] ahead_session;
  logic ahead_ord_valid;
  logic [COID_W-1:0] ahead_ord_coid;
  logic [ACCOUNT_FIELD_W-1:0] ahead_ord_account;
  logic [INSTRUMENT_ID_W-1:0] ahead_ord_instrument;
  logic ahead_exe_valid;
  logic [ACCOUNT_FIELD_W-1:0] ahead_exe_account;
  logic [INSTRUMENT_ID_W-1:0] ahead_exe_instrument;
  logic ahead_rb_valid;
  logic [1:0] ahead_rb_table;
  logic [ACCOUNT_FIELD_W-1:0] ahead_rb_account;
  logic [INSTRUMENT_ID_W-1:0] ahead_rb_key;

  // An instrument command has not yet taken the order lane's port of the instrument table
  logic command_waiting;

  modport issue(
      output slot_valid, output session,
      output ord_valid, output ord, output ord_reason, output ord_launch, output ord_epoch,
      output exe_valid, output exe, output exe_reason, output exe_launch,
      output rb_valid, output rb_table, output rb_index, output rb_key,
      output ahead_session, output ahead_ord_valid, output ahead_ord_coid, output ahead_ord_account,
      output ahead_ord_instrument, output ahead_exe_valid, output ahead_exe_account,
      output ahead_exe_instrument, output ahead_rb_valid, output ahead_rb_table, output ahead_rb_account,
      output ahead_rb_key, input command_waiting
  );
  modport unit(
      input slot_valid, input session,
      input ord_valid, input ord, input ord_reason, input ord_launch, input ord_epoch,
      input exe_valid, input exe, input exe_reason, input exe_launch,
      input rb_valid, input rb_table, input rb_index, input rb_key,
      input ahead_session, input ahead_ord_valid, input ahead_ord_coid, input ahead_ord_account,
      input ahead_ord_instrument, input ahead_exe_valid, input ahead_exe_account,
      input ahead_exe_instrument, input ahead_rb_valid, input ahead_rb_table, input ahead_rb_account,
      input ahead_rb_key
  );
  modport lookup(
      input slot_valid, input session,
      input ord_valid, input ord, input ord_reason, input ord_launch, input ord_epoch,
      input exe_valid, input exe, input exe_reason, input exe_launch,
      input rb_valid, input rb_table, input rb_index, input rb_key,
      input ahead_session, input ahead_ord_valid, input ahead_ord_coid, input ahead_ord_account,
      input ahead_ord_instrument, input ahead_exe_valid, input ahead_exe_account,
      input ahead_exe_instrument, input ahead_rb_valid, input ahead_rb_table, input ahead_rb_account,
      input ahead_rb_key, output command_waiting
  );
endinterface
