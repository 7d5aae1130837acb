#ifndef LME_REGS_H
#define LME_REGS_H

#include <stdint.h>

/* register offsets, bytes from the block's base */
#define LME_ID                0x000u
#define LME_BUILD             0x004u
#define LME_CTRL              0x008u
#define LME_STATUS            0x00Cu
#define LME_HOLD_W            0x010u
#define LME_IRQ_STATUS        0x014u
#define LME_IRQ_ENABLE        0x018u
#define LME_ADMIN_ERROR       0x01Cu
#define LME_RATE_WINDOW(p)    (0x020u + 8u * (uint32_t)(p))
#define LME_RATE_LIMIT(p)     (0x024u + 8u * (uint32_t)(p))
#define LME_CMD_ARG0          0x100u
#define LME_CMD_ARG1          0x104u
#define LME_CMD_ARG2          0x108u
#define LME_CMD_ARG3          0x10Cu
#define LME_CMD_ARG4          0x110u
#define LME_CMD_ARG5          0x114u
#define LME_CMD               0x118u  /* SLVERR in replay once four commands are queued */
#define LME_TBL_INDEX         0x140u
#define LME_TBL_SELECT        0x144u
#define LME_TBL_DATA(i)       (0x148u + 4u * (uint32_t)(i))
#define LME_HASH_INSTR        0x180u
#define LME_HASH_LO           0x184u
#define LME_HASH_HI           0x188u
#define LME_HASH_EPOCH        0x18Cu
#define LME_COUNTER_LO(c)     (0x200u + 8u * (uint32_t)(c))
#define LME_COUNTER_HI(c)     (0x204u + 8u * (uint32_t)(c))

#define LME_ID_VALUE          0x4C4D4531u

/* BUILD fields */
#define LME_BUILD_ALLOC_MODE(v)       ((v) & 0x1u)
#define LME_BUILD_GATEWAYS(v)         ((((v) >> 4) & 0xFu) + 1u)
#define LME_BUILD_INSTRUMENTS(v)      ((((v) >> 16) & 0xFFFFu) + 1u)

/* CTRL and STATUS bits */
#define LME_CTRL_REPLAY               (1u << 0)
#define LME_STATUS_INIT_DONE          (1u << 0)
#define LME_STATUS_IDLE               (1u << 1)
#define LME_STATUS_REPLAY_ACTIVE      (1u << 2)
#define LME_STATUS_REPLAY_ERROR       (1u << 3)
#define LME_STATUS_REPLAY_CODE(v)     (((v) >> 8) & 0xFFu)
#define LME_STATUS_CMD_BUSY           (1u << 16)

/* replay error codes */
#define LME_REPLAY_FRAMING            1u
#define LME_REPLAY_CHECK              2u
#define LME_REPLAY_GAP                3u
#define LME_REPLAY_PAST               4u

/* interrupt bits, IRQ_STATUS is write-one-to-clear */
#define LME_IRQ_REPLAY_ERROR          (1u << 0)
#define LME_IRQ_ADMIN_ERROR           (1u << 1)

/* ADMIN_ERROR fields */
#define LME_ADMIN_ERROR_CAUSE(v)      ((v) & 0xFFu)
#define LME_ADMIN_ERROR_SEQ_LOW(v)    ((v) >> 8)

/* a HOLD_W write whose value after its byte strobes is above this stores this */
#define LME_HOLD_W_MAX_NS             10000u

/* admin command codes, written to CMD after CMD_ARG0..5 */
#define LME_OP_INSTR_REF              1u
#define LME_OP_INSTR_TICK             2u
#define LME_OP_INSTR_LIMITS           3u
#define LME_OP_INSTR_PROTECT          4u
#define LME_OP_INSTR_PHASE            5u
#define LME_OP_INSTR_ENABLE           6u
#define LME_OP_PART_CONFIG            7u
#define LME_OP_INSTR_CANCEL           8u
#define LME_OP_PART_CANCEL            9u
#define LME_OP_SNAPSHOT               10u
#define LME_OP_CHECKPOINT             11u

/* CMD_ARG0 packing */
#define LME_ARG0(instrument, participant) \
  (((uint32_t)(instrument) & 0xFFFFu) | (((uint32_t)(participant) & 0xFFFFu) << 16))

/* PART_CONFIG scope byte */
#define LME_PART_SCOPE(enable, stp_mode, home) \
  (((uint32_t)(enable) & 0x1u) | (((uint32_t)(stp_mode) & 0x3u) << 1) | (((uint32_t)(home) & 0xFu) << 4))

/* phases */
#define LME_PHASE_CLOSED              0u
#define LME_PHASE_PRE_OPEN            1u
#define LME_PHASE_CONTINUOUS          2u
#define LME_PHASE_HALTED              3u
#define LME_PHASE_CLOSING             4u

/* self-trade modes */
#define LME_STP_CANCEL_NEWEST         0u
#define LME_STP_CANCEL_OLDEST         1u
#define LME_STP_CANCEL_BOTH           2u

/* table readout selection */
#define LME_TBL_INSTRUMENT            0u
#define LME_TBL_PARTICIPANT           1u

/* TBL_DATA words of an instrument entry */
#define LME_TBL_WORDS                 9u
#define LME_TBL_STATE                 0u
#define LME_TBL_TICK_SIZE             1u
#define LME_TBL_LOT_SIZE              2u
#define LME_TBL_REF_PRICE_LO          3u
#define LME_TBL_REF_PRICE_HI          4u
#define LME_TBL_BAND                  5u
#define LME_TBL_MAX_QTY               6u
#define LME_TBL_PROTECT               7u
#define LME_TBL_MIN_ALLOC             8u

/* counters */
#define LME_CNT_SEQUENCED             0u
#define LME_CNT_INGRESS_REJECT        1u
#define LME_CNT_PRETRADE_REJECT       2u  /* STORE_FULL included */
#define LME_CNT_LATE                  3u
#define LME_CNT_FILL                  4u  /* fill events, one for each pair of fill reports */
#define LME_CNT_DISCARD               5u
#define LME_CNT_CORE_CYCLE            6u
#define LME_CNT_ADMIN_ERROR           7u

#endif
