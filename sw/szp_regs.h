/* Suizhou-PTR register map */

#ifndef SZP_REGS_H
#define SZP_REGS_H

#include <stdint.h>

/* Identification and status */
#define SZP_REG_ID              0x0000u
#define SZP_REG_VERSION         0x0004u
#define SZP_REG_BUILD           0x0008u
#define SZP_REG_STATUS          0x000Cu
#define SZP_REG_IRQ_STATUS      0x0010u
#define SZP_REG_IRQ_MASK        0x0014u
#define SZP_REG_SCRATCH         0x0018u

#define SZP_ID_VALUE            0x535A5031u
#define SZP_STATUS_BUSY         (1u << 0)
#define SZP_STATUS_RECORD_SEEN  (1u << 1)
#define SZP_IRQ_ANOMALY         (1u << 0)
#define SZP_IRQ_KILL_DONE       (1u << 1)

#define SZP_BUILD_SESSIONS(v)         ((v) & 0xFFu)
#define SZP_BUILD_LOG2_ACCOUNTS(v)    (((v) >> 8) & 0xFFu)
#define SZP_BUILD_LOG2_INSTRUMENTS(v) (((v) >> 16) & 0xFFu)
#define SZP_BUILD_LOG2_HANDLES(v)     (((v) >> 24) & 0xFFu)

/* Epochs */
#define SZP_REG_EPOCH_LOW       0x0020u
#define SZP_REG_EPOCH_HIGH      0x0024u
#define SZP_REG_COMMIT          0x0028u

/* Staging window */
#define SZP_REG_STAGE_TABLE     0x0100u
#define SZP_REG_STAGE_INDEX     0x0104u
#define SZP_REG_STAGE_CMD       0x0108u
#define SZP_REG_STAGE_STATUS    0x010Cu
#define SZP_REG_STAGE_DATA(n)   (0x0140u + 4u * (uint32_t)(n))
#define SZP_STAGE_WORDS         16u

#define SZP_TABLE_ACCOUNT       0u
#define SZP_TABLE_INSTRUMENT    1u
#define SZP_TABLE_SESSION       2u
#define SZP_TABLE_GLOBAL        3u

#define SZP_STAGE_CMD_WRITE     1u
#define SZP_STAGE_CMD_READ      2u
#define SZP_STAGE_BUSY          (1u << 0)
#define SZP_STAGE_ERROR(v)      (((v) >> 4) & 0xFu)
#define SZP_STAGE_ERROR_NONE    0u
#define SZP_STAGE_ERROR_INDEX   1u
#define SZP_STAGE_ERROR_TICK    2u
#define SZP_STAGE_ERROR_TABLE   3u

/* Account limits entry bit positions */
#define SZP_ACCOUNT_OPEN_BUY_LSB   0u
#define SZP_ACCOUNT_OPEN_SELL_LSB  96u
#define SZP_ACCOUNT_NET_LONG_LSB   192u
#define SZP_ACCOUNT_NET_SHORT_LSB  288u
#define SZP_ACCOUNT_GROSS_LSB      384u
#define SZP_ACCOUNT_ENABLED_BIT    480u

/* Instrument limits entry bit positions */
#define SZP_INSTR_TICK_INVERSE_LSB  0u
#define SZP_INSTR_TICK_BOUND_LSB    64u
#define SZP_INSTR_MAX_QUANTITY_LSB  128u
#define SZP_INSTR_MAX_NOTIONAL_LSB  160u
#define SZP_INSTR_MAX_LONG_LSB      256u
#define SZP_INSTR_MAX_SHORT_LSB     320u
#define SZP_INSTR_COLLAR_BPS_LSB    384u
#define SZP_INSTR_TICK_SHIFT_LSB    400u
#define SZP_INSTR_RESTRICTED_BIT    406u
#define SZP_INSTR_HALTED_BIT        407u
#define SZP_INSTR_NEEDS_REF_BIT     408u
#define SZP_INSTR_TICK_ODD_LSB      448u

/* Session limits entry bit positions, 16-bit rate settings */
#define SZP_SESSION_MSG_REFILL_LSB    0u
#define SZP_SESSION_MSG_BURST_LSB     16u
#define SZP_SESSION_ORDER_REFILL_LSB  32u
#define SZP_SESSION_ORDER_BURST_LSB   48u

/* Global limits entry bit positions */
#define SZP_GLOBAL_MAX_REF_AGE_LSB          0u
#define SZP_GLOBAL_ACCOUNT_MSG_REFILL_LSB   32u
#define SZP_GLOBAL_ACCOUNT_MSG_BURST_LSB    48u
#define SZP_GLOBAL_ACCOUNT_ORDER_REFILL_LSB 64u
#define SZP_GLOBAL_ACCOUNT_ORDER_BURST_LSB  80u

/* Rate buckets: refill is in 1/65,536 token per 256-cycle tick */
#define SZP_RATE_TOKEN        65536u
#define SZP_RATE_TICK_CYCLES  256u

/* Instrument commands */
#define SZP_REG_INSTR_ID        0x0200u
#define SZP_REG_INSTR_INDEX     0x0204u
#define SZP_REG_INSTR_CMD       0x0208u
#define SZP_REG_INSTR_STATUS    0x020Cu

#define SZP_INSTR_CMD_INSERT    1u
#define SZP_INSTR_CMD_DELETE    2u
#define SZP_INSTR_CMD_FIND      3u
#define SZP_INSTR_BUSY          (1u << 0)
#define SZP_INSTR_RESULT(v)     (((v) >> 4) & 0x7u)
#define SZP_INSTR_INDEX_OF(v)   (((v) >> 16) & 0xFFFFu)
#define SZP_INSTR_SUCCESS       0u
#define SZP_INSTR_DUPLICATE     1u
#define SZP_INSTR_FULL          2u
#define SZP_INSTR_NOT_FOUND     3u
#define SZP_INSTR_BAD_INDEX     4u

/* Kill registers */
#define SZP_REG_KILL_GLOBAL     0x0300u
#define SZP_REG_KILL_SESSION    0x0304u
#define SZP_REG_KILL_ACCOUNT    0x0308u
#define SZP_REG_KILL_CMD        0x030Cu
#define SZP_REG_KILL_STATUS     0x0310u
#define SZP_KILL_CMD_KILL       1u
#define SZP_KILL_CMD_RELEASE    2u
#define SZP_KILL_STATUS_BUSY    (1u << 0)
#define SZP_KILL_STATUS_DONE    (1u << 1)
#define SZP_KILL_STATUS_WAITING(s) (1u << (8 + (s)))
#define SZP_KILL_STATUS_ACCOUNTS_SHIFT 16u
#define SZP_KILL_STATUS_ACCOUNTS_MASK  (0xFu << 16)
#define SZP_KILL_ACCOUNTS_MAX   8u
#define SZP_KILL_SWEEP_START    23u

/* Session registers */
#define SZP_REG_SESSION(s)             (0x0400u + 0x10u * (uint32_t)(s))
#define SZP_REG_SESSION_CONTROL(s)     (SZP_REG_SESSION(s) + 0x0u)
#define SZP_REG_SESSION_CANCEL_GAP(s)  (SZP_REG_SESSION(s) + 0x4u)
#define SZP_REG_SESSION_ORDER_SEQ(s)   (SZP_REG_SESSION(s) + 0x8u)
#define SZP_REG_SESSION_EXEC_SEQ(s)    (SZP_REG_SESSION(s) + 0xCu)
#define SZP_SESSION_CANCEL_ON_DISCONNECT (1u << 0)

/* Readback */
#define SZP_REG_READ_TABLE      0x0500u
#define SZP_REG_READ_INDEX      0x0504u
#define SZP_REG_READ_KEY        0x0508u
#define SZP_REG_READ_CMD        0x050Cu
#define SZP_REG_READ_STATUS     0x0510u
#define SZP_REG_READ_DATA(n)    (0x0540u + 4u * (uint32_t)(n))

#define SZP_READ_ACCOUNT_LEDGER   0u
#define SZP_READ_POSITION_LEDGER  1u
#define SZP_READ_ORDER_STATE      2u
#define SZP_READ_COUNTERS         3u
#define SZP_READ_CMD_START        1u
#define SZP_READ_CMD_CLEAR        2u
#define SZP_READ_BUSY             (1u << 0)
#define SZP_READ_HIT              (1u << 1)

/* Counters */
#define SZP_REG_ANOMALY_COUNT   0x0600u
#define SZP_REG_REF_DROP_COUNT  0x0604u

/* Per-account counters, READ_DATA word numbers */
#define SZP_COUNT_DECIDED          0u
#define SZP_COUNT_ACCEPTED         1u
#define SZP_COUNT_REJECT_FRAMING   2u
#define SZP_COUNT_REJECT_ACCOUNT   3u
#define SZP_COUNT_REJECT_RATE      4u
#define SZP_COUNT_REJECT_KILLED    5u
#define SZP_COUNT_REJECT_ORDER     6u
#define SZP_COUNT_REJECT_STATIC    7u
#define SZP_COUNT_REJECT_EXPOSURE  8u
#define SZP_COUNT_REJECT_CAPACITY  9u
#define SZP_COUNT_REPORTS          10u
#define SZP_COUNT_FILLS            11u
#define SZP_COUNT_FLAGGED          12u

/* Audit record kinds and field positions (bit offsets in the 512-bit record) */
#define SZP_AUDIT_ACCEPT           1u
#define SZP_AUDIT_REJECT           2u
#define SZP_AUDIT_GATE_CANCEL      3u
#define SZP_AUDIT_EXEC_FLAGGED     4u
#define SZP_AUDIT_COMMIT           5u
#define SZP_AUDIT_TIMESTAMP_LSB    0u
#define SZP_AUDIT_EPOCH_LSB        64u
#define SZP_AUDIT_SEQUENCE_LSB     96u
#define SZP_AUDIT_SLOT_LSB         128u
#define SZP_AUDIT_KIND_LSB         160u
#define SZP_AUDIT_SESSION_LSB      168u
#define SZP_AUDIT_REASON_LSB       176u
#define SZP_AUDIT_SEQ_NUM_LSB      192u
#define SZP_AUDIT_HANDLE_LSB       224u
#define SZP_AUDIT_GENERATION_LSB   240u
#define SZP_AUDIT_MSG_TYPE_LSB     248u
#define SZP_AUDIT_COID_LSB         256u
#define SZP_AUDIT_ACCOUNT_LSB      320u
#define SZP_AUDIT_SIDE_LSB         336u
#define SZP_AUDIT_TIF_LSB          344u
#define SZP_AUDIT_FLAGS_LSB        352u
#define SZP_AUDIT_ANOMALY_LSB      360u
#define SZP_AUDIT_INSTRUMENT_LSB   368u
#define SZP_AUDIT_PRICE_LSB        400u
#define SZP_AUDIT_QUANTITY_LSB     464u
#define SZP_AUDIT_FIFO_RECORDS     128u
#define SZP_AUDIT_HIGH_WATER       80u

/* Reject reasons, lower code wins */
enum szp_reason {
  SZP_REASON_NONE = 0,
  SZP_REASON_MALFORMED_LENGTH = 1,
  SZP_REASON_MALFORMED_KEEP = 2,
  SZP_REASON_UNKNOWN_TYPE = 3,
  SZP_REASON_WRONG_SESSION = 4,
  SZP_REASON_SEQUENCE = 5,
  SZP_REASON_BAD_FIELD = 6,
  SZP_REASON_UNKNOWN_ACCOUNT = 7,
  SZP_REASON_SESSION_MSG_RATE = 8,
  SZP_REASON_ACCOUNT_MSG_RATE = 9,
  SZP_REASON_KILLED = 10,
  SZP_REASON_UNKNOWN_INSTRUMENT = 11,
  SZP_REASON_DUPLICATE_COID = 12,
  SZP_REASON_UNKNOWN_ORDER = 13,
  SZP_REASON_ORDER_MISMATCH = 14,
  SZP_REASON_CANCEL_PENDING = 15,
  SZP_REASON_REPLACE_PENDING = 16,
  SZP_REASON_QTY_BELOW_FILLED = 17,
  SZP_REASON_RESTRICTED = 18,
  SZP_REASON_HALTED = 19,
  SZP_REASON_MAX_QUANTITY = 20,
  SZP_REASON_TICK_SIZE = 21,
  SZP_REASON_NO_REFERENCE = 22,
  SZP_REASON_STALE_REFERENCE = 23,
  SZP_REASON_PRICE_COLLAR = 24,
  SZP_REASON_MAX_NOTIONAL = 25,
  SZP_REASON_SESSION_ORDER_RATE = 26,
  SZP_REASON_ACCOUNT_ORDER_RATE = 27,
  SZP_REASON_OPEN_BUY_LIMIT = 28,
  SZP_REASON_OPEN_SELL_LIMIT = 29,
  SZP_REASON_NET_LONG_LIMIT = 30,
  SZP_REASON_NET_SHORT_LIMIT = 31,
  SZP_REASON_GROSS_LIMIT = 32,
  SZP_REASON_POSITION_LONG_LIMIT = 33,
  SZP_REASON_POSITION_SHORT_LIMIT = 34,
  SZP_REASON_CAPACITY_ORDERS = 35,
  SZP_REASON_CAPACITY_COID = 36,
  SZP_REASON_CAPACITY_POSITIONS = 37
};

#endif
