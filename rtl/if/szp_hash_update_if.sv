// Hash table deletes and frees decided at L

interface szp_hash_update_if (
    input logic clk
);
  import szp_pkg::*;

  // Client order ID of an order that became terminal
  logic coid_delete_valid;
  logic [SESSION_W-1:0] coid_delete_session;
  logic [COID_W-1:0] coid_delete_coid;
  logic [HANDLE_W-1:0] coid_delete_handle;
  logic [GEN_W-1:0] coid_delete_generation;

  // Positions entry that became flat
  logic ai_free_valid;
  logic [AI_INDEX_W-1:0] ai_free_index;
  logic [ACCOUNT_FIELD_W-1:0] ai_free_account;
  logic [INSTRUMENT_ID_W-1:0] ai_free_instrument;

  modport order_table(
      output coid_delete_valid, output coid_delete_session, output coid_delete_coid,
      output coid_delete_handle, output coid_delete_generation
  );
  modport exposure(
      output ai_free_valid, output ai_free_index, output ai_free_account, output ai_free_instrument
  );
  modport lookup(
      input coid_delete_valid, input coid_delete_session, input coid_delete_coid,
      input coid_delete_handle, input coid_delete_generation,
      input ai_free_valid, input ai_free_index, input ai_free_account, input ai_free_instrument
  );
endinterface
