// Register map outcomes

class szp_model_registers;
  // Offsets of the register map
  localparam logic [15:0] ADDRESS_STATUS = 16'h000C;
  localparam logic [15:0] ADDRESS_COMMIT = 16'h0028;
  localparam logic [15:0] ADDRESS_STAGE_CMD = 16'h0108;
  localparam logic [15:0] ADDRESS_INSTR_CMD = 16'h0208;
  localparam logic [15:0] ADDRESS_KILL_SESSION = 16'h0304;
  localparam logic [15:0] ADDRESS_KILL_CMD = 16'h030C;
  localparam logic [15:0] ADDRESS_READ_CMD = 16'h050C;

  // Staging errors
  localparam int STAGE_OK = 0;
  localparam int STAGE_INDEX_RANGE = 1;
  localparam int STAGE_TICK = 2;
  localparam int STAGE_BAD_TABLE = 3;

  int num_sessions;
  int num_accounts;
  int num_instruments;

  // Reads and checks made against the outcomes below
  int write_only_reads;
  int kill_session_reads;
  int status_reads;
  int mismatches;

  function new(int num_sessions, int num_accounts, int num_instruments);
    this.num_sessions = num_sessions;
    this.num_accounts = num_accounts;
    this.num_instruments = num_instruments;
  endfunction

  static function bit write_only(logic [15:0] address);
    return address inside {ADDRESS_COMMIT, ADDRESS_STAGE_CMD, ADDRESS_INSTR_CMD, ADDRESS_KILL_CMD,
                           ADDRESS_READ_CMD};
  endfunction

  // KILL_SESSION keeps the bits below NUM_SESSIONS only
  function logic [31:0] session_bits(logic [31:0] value);
    return num_sessions >= 32 ? value : value & ((32'd1 << num_sessions) - 32'd1);
  endfunction

  // A KILL_SESSION write releases a session when it clears one of the kept bits that is set
  function bit session_release(logic [31:0] current, logic [31:0] written);
    return (session_bits(current) & ~session_bits(written)) != 0;
  endfunction

  // Check a read that the slave answered OKAY, and return what differs
  function string check_read(logic [15:0] address, logic [31:0] data);
    string text = "";
    if (write_only(address)) begin
      write_only_reads++;
      if (data != 0) text = $sformatf("write-only register %04h reads %08h, not 0", address, data);
    end else if (address == ADDRESS_KILL_SESSION) begin
      kill_session_reads++;
      if (data != session_bits(data))
        text = $sformatf("KILL_SESSION reads %08h with bits at or above %0d set", data,
                         num_sessions);
    end else if (address == ADDRESS_STATUS) begin
      status_reads++;
      if (data[0]) text = $sformatf("STATUS reads %08h with the initialization bit set", data);
    end
    if (text != "") mismatches++;
    return text;
  endfunction

  // Error of a staging command, the highest-ranked one when several apply
  function int stage_error(int command, logic [31:0] table_select, logic [31:0] index,
                           logic [LIMIT_ENTRY_W-1:0] value);
    longint unsigned limit;
    if (table_select > 3) return STAGE_BAD_TABLE;
    case (table_select)
      0: limit = longint'(num_accounts);
      1: limit = longint'(num_instruments);
      2: limit = longint'(num_sessions);
      default: limit = 1;
    endcase
    if (longint'(index) >= limit) return STAGE_INDEX_RANGE;
    if (command == 1 && table_select == 1 && !tick_consistent(value)) return STAGE_TICK;
    return STAGE_OK;
  endfunction

  // Tick constants of an instrument entry, checked with exact products
  static function bit tick_consistent(logic [LIMIT_ENTRY_W-1:0] value);
    logic [127:0] odd = 128'(value[511:448]);
    logic [127:0] inverse = 128'(value[63:0]);
    logic [127:0] bound = 128'(value[127:64]);
    logic [127:0] full = 128'(64'hFFFF_FFFF_FFFF_FFFF);
    logic [127:0] product;
    if (odd == 0) return 1;
    if (!odd[0]) return 0;
    product = odd * inverse;
    if (product[63:0] != 64'd1) return 0;
    if (bound * odd > full) return 0;
    return (bound + 1) * odd > full;
  endfunction
endclass
