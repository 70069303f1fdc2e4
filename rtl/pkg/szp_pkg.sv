// Suizhou-PTR shared definitions

package szp_pkg;

  // Build sizes
  localparam int unsigned LARGE_SESSIONS = 4;
  localparam int unsigned LARGE_ACCOUNTS = 4096;
  localparam int unsigned LARGE_INSTRUMENTS = 32768;
  localparam int unsigned LARGE_HANDLES = 65536;
  localparam int unsigned SMALL_SESSIONS = 1;
  localparam int unsigned SMALL_ACCOUNTS = 256;
  localparam int unsigned SMALL_INSTRUMENTS = 4096;
  localparam int unsigned SMALL_HANDLES = 8192;
  localparam int unsigned TINY_SESSIONS = 2;
  localparam int unsigned TINY_ACCOUNTS = 2;
  localparam int unsigned TINY_INSTRUMENTS = 4;
  localparam int unsigned TINY_HANDLES = 8;
  localparam int unsigned MAX_SESSIONS = 4;

  // Stream and record geometry
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned KEEP_W = BEAT_W / 8;
  localparam int unsigned RECORD_BEATS = 6;
  localparam int unsigned RECORD_W = RECORD_BEATS * BEAT_W;
  localparam int unsigned REF_BEATS = 2;
  localparam int unsigned REF_W = REF_BEATS * BEAT_W;
  localparam int unsigned AUDIT_RECORD_W = 512;
  localparam int unsigned AUDIT_BEAT_W = 2 * AUDIT_RECORD_W;
  localparam int unsigned RECORD_SPACING = 6;

  // Field widths
  localparam int unsigned TYPE_W = 8;
  localparam int unsigned SESSION_FIELD_W = 8;
  localparam int unsigned SESSION_W = 2;
  localparam int unsigned SIDE_W = 8;
  localparam int unsigned TIF_W = 8;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned COID_W = 64;
  localparam int unsigned PRICE_W = 64;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned ACCOUNT_FIELD_W = 16;
  localparam int unsigned INSTRUMENT_ID_W = 32;
  localparam int unsigned INSTRUMENT_INDEX_W = 16;
  localparam int unsigned HANDLE_W = 16;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned FLAGS_W = 8;
  localparam int unsigned REASON_W = 16;
  localparam int unsigned EPOCH_FIELD_W = 32;
  localparam int unsigned EPOCH_W = 64;
  localparam int unsigned NOTIONAL_W = 96;
  localparam int unsigned POSITION_W = 64;
  localparam int unsigned TIMESTAMP_W = 64;
  localparam int unsigned STAMP_W = 6;
  localparam int unsigned AI_INDEX_W = 17;

  // Pipeline stages, counted from the slot cycle S
  localparam int unsigned STAGE_SLOT = 0;
  localparam int unsigned STAGE_LOOKUP = 3;
  localparam int unsigned STAGE_SECOND_DATA = 5;
  localparam int unsigned STAGE_VERDICT = 9;
  localparam int unsigned STAGE_LEDGER = 10;
  localparam int unsigned STAGE_HANDOFF = 11;
  localparam int unsigned DECISION_LATENCY = 20;
  localparam int unsigned COMMIT_DELAY = 8;
  localparam int unsigned KILL_DELAY = 8;
  localparam int unsigned KILL_SWEEP_START = 23;
  localparam int unsigned STAGING_HOLD = 32;

  // Order record types
  localparam logic [TYPE_W-1:0] TYPE_NEW = 8'h01;
  localparam logic [TYPE_W-1:0] TYPE_CANCEL = 8'h02;
  localparam logic [TYPE_W-1:0] TYPE_REPLACE = 8'h03;
  localparam logic [TYPE_W-1:0] TYPE_REJECT = 8'h80;

  // Execution report types
  localparam logic [TYPE_W-1:0] EXEC_ACK = 8'h20;
  localparam logic [TYPE_W-1:0] EXEC_PARTIAL_FILL = 8'h21;
  localparam logic [TYPE_W-1:0] EXEC_FILL = 8'h22;
  localparam logic [TYPE_W-1:0] EXEC_CANCELLED = 8'h23;
  localparam logic [TYPE_W-1:0] EXEC_REPLACED = 8'h24;
  localparam logic [TYPE_W-1:0] EXEC_REJECTED = 8'h25;
  localparam logic [TYPE_W-1:0] EXEC_CANCEL_REJECTED = 8'h26;
  localparam logic [TYPE_W-1:0] EXEC_REPLACE_REJECTED = 8'h27;

  // Reference price record type and flags
  localparam logic [TYPE_W-1:0] TYPE_REFERENCE = 8'h30;
  localparam int unsigned REF_FLAG_CLEAR = 0;

  // Framer stream kinds
  localparam int unsigned FRAMER_ORDER = 0;
  localparam int unsigned FRAMER_EXECUTION = 1;
  localparam int unsigned FRAMER_REFERENCE = 2;

  // Sides and time in force
  localparam logic [SIDE_W-1:0] SIDE_BUY = 8'd0;
  localparam logic [SIDE_W-1:0] SIDE_SELL = 8'd1;
  localparam logic [TIF_W-1:0] TIF_DAY = 8'd0;
  localparam logic [TIF_W-1:0] TIF_IOC = 8'd1;
  localparam logic [TIF_W-1:0] TIF_FOK = 8'd2;
  localparam logic [TIF_W-1:0] TIF_GTC = 8'd3;

  // Order record flags
  localparam int unsigned FLAG_GATE_CANCEL = 0;

  // Reject reasons; a lower code has the higher priority
  typedef enum logic [REASON_W-1:0] {
    REASON_NONE                = 16'd0,
    REASON_MALFORMED_LENGTH    = 16'd1,
    REASON_MALFORMED_KEEP      = 16'd2,
    REASON_UNKNOWN_TYPE        = 16'd3,
    REASON_WRONG_SESSION       = 16'd4,
    REASON_SEQUENCE            = 16'd5,
    REASON_BAD_FIELD           = 16'd6,
    REASON_UNKNOWN_ACCOUNT     = 16'd7,
    REASON_SESSION_MSG_RATE    = 16'd8,
    REASON_ACCOUNT_MSG_RATE    = 16'd9,
    REASON_KILLED              = 16'd10,
    REASON_UNKNOWN_INSTRUMENT  = 16'd11,
    REASON_DUPLICATE_COID      = 16'd12,
    REASON_UNKNOWN_ORDER       = 16'd13,
    REASON_ORDER_MISMATCH      = 16'd14,
    REASON_CANCEL_PENDING      = 16'd15,
    REASON_REPLACE_PENDING     = 16'd16,
    REASON_QTY_BELOW_FILLED    = 16'd17,
    REASON_RESTRICTED          = 16'd18,
    REASON_HALTED              = 16'd19,
    REASON_MAX_QUANTITY        = 16'd20,
    REASON_TICK_SIZE           = 16'd21,
    REASON_NO_REFERENCE        = 16'd22,
    REASON_STALE_REFERENCE     = 16'd23,
    REASON_PRICE_COLLAR        = 16'd24,
    REASON_MAX_NOTIONAL        = 16'd25,
    REASON_SESSION_ORDER_RATE  = 16'd26,
    REASON_ACCOUNT_ORDER_RATE  = 16'd27,
    REASON_OPEN_BUY_LIMIT      = 16'd28,
    REASON_OPEN_SELL_LIMIT     = 16'd29,
    REASON_NET_LONG_LIMIT      = 16'd30,
    REASON_NET_SHORT_LIMIT     = 16'd31,
    REASON_GROSS_LIMIT         = 16'd32,
    REASON_POSITION_LONG_LIMIT = 16'd33,
    REASON_POSITION_SHORT_LIMIT = 16'd34,
    REASON_CAPACITY_ORDERS     = 16'd35,
    REASON_CAPACITY_COID       = 16'd36,
    REASON_CAPACITY_POSITIONS  = 16'd37
  } reason_e;

  // Execution anomaly flags
  localparam int unsigned ANOMALY_W = 8;
  localparam int unsigned ANOMALY_MALFORMED = 0;
  localparam int unsigned ANOMALY_UNKNOWN = 1;
  localparam int unsigned ANOMALY_LATE_FILL = 2;
  localparam int unsigned ANOMALY_OVERFILL = 3;
  localparam int unsigned ANOMALY_UNATTRIBUTED = 4;
  localparam int unsigned ANOMALY_UNEXPECTED = 5;
  localparam int unsigned ANOMALY_POSITION_FULL = 6;

  // Order record, beat 5 first so that beat b is bits [64*b +: 64]
  typedef struct packed {
    logic [31:0] reserved;
    logic [EPOCH_FIELD_W-1:0] epoch;
    logic [FLAGS_W-1:0] flags;
    logic [GEN_W-1:0] generation;
    logic [HANDLE_W-1:0] handle;
    logic [INSTRUMENT_ID_W-1:0] instrument;
    logic [REASON_W-1:0] reason;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [QTY_W-1:0] quantity;
    logic [PRICE_W-1:0] price;
    logic [COID_W-1:0] coid;
    logic [SEQ_W-1:0] seq_num;
    logic [TIF_W-1:0] tif;
    logic [SIDE_W-1:0] side;
    logic [SESSION_FIELD_W-1:0] session;
    logic [TYPE_W-1:0] msg_type;
  } order_rec_t;

  // Execution report, same beat order
  typedef struct packed {
    logic [63:0] reserved5;
    logic [7:0] reserved4;
    logic [GEN_W-1:0] generation;
    logic [HANDLE_W-1:0] handle;
    logic [INSTRUMENT_ID_W-1:0] instrument;
    logic [15:0] reserved3;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [QTY_W-1:0] last_qty;
    logic [PRICE_W-1:0] last_price;
    logic [COID_W-1:0] coid;
    logic [SEQ_W-1:0] seq_num;
    logic [7:0] reserved0;
    logic [SIDE_W-1:0] side;
    logic [SESSION_FIELD_W-1:0] session;
    logic [TYPE_W-1:0] msg_type;
  } exec_rec_t;

  // Reference price record
  typedef struct packed {
    logic [PRICE_W-1:0] price;
    logic [31:0] instrument_index;
    logic [15:0] reserved;
    logic [7:0] flags;
    logic [TYPE_W-1:0] msg_type;
  } ref_rec_t;

  // Audit record kinds
  localparam logic [7:0] AUDIT_ACCEPT = 8'd1;
  localparam logic [7:0] AUDIT_REJECT = 8'd2;
  localparam logic [7:0] AUDIT_GATE_CANCEL = 8'd3;
  localparam logic [7:0] AUDIT_EXEC_FLAGGED = 8'd4;
  localparam logic [7:0] AUDIT_COMMIT = 8'd5;

  // Audit record, 512 bits, timestamp in the low bits
  typedef struct packed {
    logic [15:0] reserved;
    logic [QTY_W-1:0] quantity;
    logic [PRICE_W-1:0] price;
    logic [INSTRUMENT_ID_W-1:0] instrument;
    logic [ANOMALY_W-1:0] anomaly;
    logic [FLAGS_W-1:0] flags;
    logic [TIF_W-1:0] tif;
    logic [SIDE_W-1:0] side;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [COID_W-1:0] coid;
    logic [TYPE_W-1:0] msg_type;
    logic [GEN_W-1:0] generation;
    logic [HANDLE_W-1:0] handle;
    logic [SEQ_W-1:0] seq_num;
    logic [REASON_W-1:0] reason;
    logic [7:0] session;
    logic [7:0] kind;
    logic [31:0] slot;
    logic [31:0] audit_sequence;
    logic [EPOCH_FIELD_W-1:0] epoch;
    logic [TIMESTAMP_W-1:0] timestamp;
  } audit_rec_t;

  // Limit entries, 512 bits each, bit 0 in the least significant field
  typedef struct packed {
    logic [27:0] reserved;
    logic [3:0] flags;
    logic [NOTIONAL_W-1:0] gross;
    logic [NOTIONAL_W-1:0] net_short;
    logic [NOTIONAL_W-1:0] net_long;
    logic [NOTIONAL_W-1:0] open_sell;
    logic [NOTIONAL_W-1:0] open_buy;
  } account_limits_t;
  localparam int unsigned ACCOUNT_FLAG_ENABLED = 0;

  // Instrument limits entry
  typedef struct packed {
    logic [63:0] tick_odd;
    logic [37:0] reserved;
    logic [3:0] flags;
    logic [5:0] tick_shift;
    logic [15:0] collar_bps;
    logic [POSITION_W-1:0] max_short;
    logic [POSITION_W-1:0] max_long;
    logic [NOTIONAL_W-1:0] max_notional;
    logic [QTY_W-1:0] max_quantity;
    logic [63:0] tick_bound;
    logic [63:0] tick_inverse;
  } instrument_limits_t;
  localparam int unsigned INSTRUMENT_FLAG_RESTRICTED = 0;
  localparam int unsigned INSTRUMENT_FLAG_HALTED = 1;
  localparam int unsigned INSTRUMENT_FLAG_NEEDS_REFERENCE = 2;

  // Session limits entry
  typedef struct packed {
    logic [447:0] reserved;
    logic [15:0] order_burst;
    logic [15:0] order_refill;
    logic [15:0] message_burst;
    logic [15:0] message_refill;
  } session_limits_t;

  // Global limits entry
  typedef struct packed {
    logic [415:0] reserved;
    logic [15:0] account_order_burst;
    logic [15:0] account_order_refill;
    logic [15:0] account_message_burst;
    logic [15:0] account_message_refill;
    logic [31:0] max_reference_age;
  } global_limits_t;

  // Rate bucket arithmetic: levels in 1/65,536 token, refill per 256-cycle tick
  localparam int unsigned RATE_FRACTION_W = 16;
  localparam int unsigned RATE_TICK_SHIFT = 8;

  localparam int unsigned LIMIT_ENTRY_W = 512;
  localparam int unsigned TABLE_SEL_W = 2;
  localparam logic [TABLE_SEL_W-1:0] TABLE_ACCOUNT = 2'd0;
  localparam logic [TABLE_SEL_W-1:0] TABLE_INSTRUMENT = 2'd1;
  localparam logic [TABLE_SEL_W-1:0] TABLE_SESSION = 2'd2;
  localparam logic [TABLE_SEL_W-1:0] TABLE_GLOBAL = 2'd3;

  // Register map, byte addresses
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_MASK = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRATCH = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] REG_EPOCH_LOW = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] REG_EPOCH_HIGH = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAGE_TABLE = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAGE_INDEX = 16'h0104;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAGE_CMD = 16'h0108;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAGE_STATUS = 16'h010C;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAGE_DATA = 16'h0140;
  localparam logic [AXIL_ADDR_W-1:0] REG_INSTR_ID = 16'h0200;
  localparam logic [AXIL_ADDR_W-1:0] REG_INSTR_INDEX = 16'h0204;
  localparam logic [AXIL_ADDR_W-1:0] REG_INSTR_CMD = 16'h0208;
  localparam logic [AXIL_ADDR_W-1:0] REG_INSTR_STATUS = 16'h020C;
  localparam logic [AXIL_ADDR_W-1:0] REG_KILL_GLOBAL = 16'h0300;
  localparam logic [AXIL_ADDR_W-1:0] REG_KILL_SESSION = 16'h0304;
  localparam logic [AXIL_ADDR_W-1:0] REG_KILL_ACCOUNT = 16'h0308;
  localparam logic [AXIL_ADDR_W-1:0] REG_KILL_CMD = 16'h030C;
  localparam logic [AXIL_ADDR_W-1:0] REG_KILL_STATUS = 16'h0310;
  localparam logic [AXIL_ADDR_W-1:0] REG_SESSION_BASE = 16'h0400;
  localparam logic [AXIL_ADDR_W-1:0] REG_SESSION_STRIDE = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_READ_TABLE = 16'h0500;
  localparam logic [AXIL_ADDR_W-1:0] REG_READ_INDEX = 16'h0504;
  localparam logic [AXIL_ADDR_W-1:0] REG_READ_KEY = 16'h0508;
  localparam logic [AXIL_ADDR_W-1:0] REG_READ_CMD = 16'h050C;
  localparam logic [AXIL_ADDR_W-1:0] REG_READ_STATUS = 16'h0510;
  localparam logic [AXIL_ADDR_W-1:0] REG_READ_DATA = 16'h0540;
  localparam logic [AXIL_ADDR_W-1:0] REG_ANOMALY_COUNT = 16'h0600;
  localparam logic [AXIL_ADDR_W-1:0] REG_REF_DROP_COUNT = 16'h0604;

  localparam logic [31:0] ID_VALUE = 32'h535A_5031;

  // Notional of a quantity at a price, exact in 96 bits
  function automatic logic [NOTIONAL_W-1:0] magnitude(input logic [PRICE_W-1:0] price);
    magnitude = {32'd0, (price[PRICE_W-1] ? (~price + 64'd1) : price)};
  endfunction

endpackage
