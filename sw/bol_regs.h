/* Bollard-SSF registers and table addresses */

#ifndef BOL_REGS_H
#define BOL_REGS_H

#include <stdint.h>

/* Register offsets on the AXI4-Lite port */
#define BOL_REG_ID 0x00u
#define BOL_REG_FEATURES 0x04u
#define BOL_REG_SIZE 0x08u
#define BOL_REG_CONTROL 0x10u
#define BOL_REG_STATUS 0x14u
#define BOL_REG_VIOLATION 0x18u
#define BOL_REG_FLIP_CAP 0x20u
#define BOL_REG_DEADLINE 0x24u
#define BOL_REG_BP_ITERATIONS 0x28u
#define BOL_REG_BP_SCALE 0x2Cu
#define BOL_REG_BP_PRIOR 0x30u
#define BOL_REG_BP_RESERVE 0x34u
#define BOL_REG_READOUT_LIMIT 0x38u
#define BOL_REG_NUM_LOGICALS 0x3Cu
#define BOL_REG_NUM_QUBITS 0x40u
#define BOL_REG_X_GENERATORS 0x44u
#define BOL_REG_Z_GENERATORS 0x48u
#define BOL_REG_BP_BEATS 0x4Cu
#define BOL_REG_ROUNDS 0x50u
#define BOL_REG_OVERRUNS 0x54u
#define BOL_REG_DEADLINE_STOPS 0x58u
#define BOL_REG_FRAMING_ERRORS 0x5Cu
#define BOL_REG_NO_CODE_ROUNDS 0x60u
#define BOL_REG_READOUTS 0x64u
#define BOL_REG_READOUT_LIMIT_STOPS 0x68u
#define BOL_REG_ERRORS 0x70u
#define BOL_REG_IRQ_ENABLE 0x74u
#define BOL_REG_WINDOW 0x78u
#define BOL_REG_SOFT 0x7Cu
#define BOL_REG_LLR_SHADOW0 0x80u
#define BOL_REG_LLR_SHADOW1 0x84u
#define BOL_REG_LLR_SHADOW2 0x88u
#define BOL_REG_LLR_SHADOW3 0x8Cu
#define BOL_REG_LLR_TABLE0 0x90u
#define BOL_REG_LLR_TABLE1 0x94u
#define BOL_REG_LLR_TABLE2 0x98u
#define BOL_REG_LLR_TABLE3 0x9Cu

#define BOL_ID_VALUE 0x424F4C01u

/* FEATURES fields */
#define BOL_FEATURES_BP (1u << 0)
#define BOL_FEATURES_READOUT (1u << 1)
#define BOL_FEATURES_WINDOW (1u << 2)
#define BOL_FEATURES_SOFT (1u << 3)
#define BOL_FEATURES_ENGINES(v) (((v) >> 4) & 0x7u)
#define BOL_FEATURES_GUARD(v) (((v) >> 8) & 0xFFu)
#define BOL_FEATURES_LOGICALS(v) (((v) >> 16) & 0x1FFu)

/* SIZE fields */
#define BOL_SIZE_MAX_QUBITS(v) ((v) & 0xFFFu)
#define BOL_SIZE_MAX_GENS(v) (((v) >> 16) & 0xFFFu)

/* BP_BEATS fields, schedule beats per lane */
#define BOL_BP_BEATS_VALUE(x, z) (((uint32_t)(x) & 0x1FFu) | (((uint32_t)(z) & 0x1FFu) << 16))
#define BOL_BP_BEATS_X(v) ((v) & 0x1FFu)
#define BOL_BP_BEATS_Z(v) (((v) >> 16) & 0x1FFu)
#define BOL_BP_MAX_BEATS 256u

/* WINDOW fields: W written in bits 1:0, pending and effective W as read */
#define BOL_WINDOW_SINGLE 1u
#define BOL_WINDOW_TWO_LAYERS 2u
#define BOL_WINDOW_VALUE(w) ((uint32_t)(w) & 0x3u)
#define BOL_WINDOW_PENDING(v) ((v) & 0x3u)
#define BOL_WINDOW_EFFECTIVE(v) (((v) >> 16) & 0x3u)

/* SOFT field */
#define BOL_SOFT_ON (1u << 0)

/* LLR_SHADOW and LLR_TABLE fields: class k in register k / 4, byte k % 4 */
#define BOL_LLR_CLASSES 16u
#define BOL_LLR_MAX 127u
#define BOL_LLR_RESET_WORD 0x7F7F7F7Fu
#define BOL_LLR_SHADOW_REG(k) (BOL_REG_LLR_SHADOW0 + 4u * ((uint32_t)(k) >> 2))
#define BOL_LLR_TABLE_REG(k) (BOL_REG_LLR_TABLE0 + 4u * ((uint32_t)(k) >> 2))
#define BOL_LLR_SHIFT(k) (8u * ((uint32_t)(k) & 0x3u))
#define BOL_LLR_STROBE(k) (1u << ((uint32_t)(k) & 0x3u))
#define BOL_LLR_FIELD(k, llr) (((uint32_t)(llr) & 0x7Fu) << BOL_LLR_SHIFT(k))
#define BOL_LLR_ENTRY(v, k) (((v) >> BOL_LLR_SHIFT(k)) & 0x7Fu)

/* Soft section of a syndrome frame: 16 classes per beat, check 16 * j + i of
   a lane in bits 4 * i + 3 : 4 * i of its beat j */
#define BOL_CLASSES_PER_BEAT 16u
#define BOL_SOFT_BEATS(checks) (((uint32_t)(checks) + 15u) / 16u)
#define BOL_CLASS_FIELD(i, c) (((uint64_t)(c) & 0xFu) << (4u * ((uint32_t)(i) & 0xFu)))

/* CONTROL commands */
#define BOL_CONTROL_LOAD_REQUEST (1u << 0)
#define BOL_CONTROL_LOAD_COMMIT (1u << 1)
#define BOL_CONTROL_FRAME_CLEAR (1u << 2)
#define BOL_CONTROL_COUNTER_CLEAR (1u << 3)
#define BOL_CONTROL_LLR_APPLY (1u << 4)

/* STATUS bits */
#define BOL_STATUS_LOAD_PENDING (1u << 0)
#define BOL_STATUS_CLEAR_BUSY (1u << 1)
#define BOL_STATUS_LOAD_MODE (1u << 2)
#define BOL_STATUS_CODE_VALID (1u << 3)
#define BOL_STATUS_FRAME_CLEAR_BUSY (1u << 4)
#define BOL_STATUS_COMMIT_REFUSED (1u << 5)
#define BOL_STATUS_IDLE (1u << 6)
#define BOL_STATUS_UNWRITTEN (1u << 7)
#define BOL_STATUS_BAD_GEOMETRY (1u << 8)
#define BOL_STATUS_VIOLATION (1u << 9)

/* VIOLATION fields */
#define BOL_VIOLATION_VALID (1u << 31)
#define BOL_VIOLATION_LANE(v) (((v) >> 30) & 0x1u)
#define BOL_VIOLATION_TABLE(v) (((v) >> 28) & 0x3u)
#define BOL_VIOLATION_KIND(v) (((v) >> 24) & 0xFu)
#define BOL_VIOLATION_DETAIL(v) (((v) >> 20) & 0xFu)
#define BOL_VIOLATION_SUB(v) (((v) >> 18) & 0x3u)
#define BOL_VIOLATION_ENTRY(v) ((v) & 0xFFFFu)

/* Violation kinds */
#define BOL_VIOL_WEIGHT 1u
#define BOL_VIOL_ADJ_COUNT 2u
#define BOL_VIOL_QUBIT_INDEX 3u
#define BOL_VIOL_CHECK_INDEX 4u
#define BOL_VIOL_MASK 5u
#define BOL_VIOL_QUBIT_DEGREE 6u
#define BOL_VIOL_GENS_COUNT 7u
#define BOL_VIOL_GEN_INDEX 8u
#define BOL_VIOL_CHECKS_COUNT 9u
#define BOL_VIOL_ENTRY_RANGE 10u
#define BOL_VIOL_WORD_ORDER 11u
#define BOL_VIOL_ADJ_ORDER 12u
#define BOL_VIOL_PLACEMENT 13u
#define BOL_VIOL_SCHEDULE 14u
#define BOL_VIOL_LOGICAL 15u

/* PLACEMENT details */
#define BOL_PLACE_DUPLICATE 0u
#define BOL_PLACE_MISSING 1u

/* SCHEDULE details */
#define BOL_SCHED_BANK 0u
#define BOL_SCHED_OUTSIDE 1u
#define BOL_SCHED_FIRST_OPEN 2u
#define BOL_SCHED_LAST_CLOSED 3u
#define BOL_SCHED_SPAN 4u
#define BOL_SCHED_EDGES 5u
#define BOL_SCHED_CHECKS 6u
#define BOL_SCHED_EMPTY 7u
#define BOL_SCHED_OPEN_END 8u
#define BOL_SCHED_ROW 9u

/* ERRORS and IRQ_ENABLE bits */
#define BOL_ERR_OVERRUN (1u << 0)
#define BOL_ERR_FRAMING (1u << 1)
#define BOL_ERR_VIOLATION (1u << 2)
#define BOL_ERR_COMMIT_REFUSED (1u << 3)
#define BOL_ERR_DEADLINE (1u << 4)
#define BOL_ERR_NO_CODE (1u << 5)
#define BOL_ERR_BP_FAULT (1u << 6)
#define BOL_ERR_READOUT_DONE (1u << 7)
#define BOL_ERR_READOUT_LIMIT (1u << 8)

/* Table address map on the AXI4 port */
#define BOL_LANE_X 0u
#define BOL_LANE_Z 1u
#define BOL_TABLE_GENERATOR 0u
#define BOL_TABLE_CHECK 1u
#define BOL_TABLE_QUBIT 2u
#define BOL_TABLE_EXTENDED 3u

#define BOL_TABLE_ADDR(lane, table, entry, shift, word) \
  (((uint32_t)(lane) << 20) | ((uint32_t)(table) << 18) | \
   ((uint32_t)(entry) << (shift)) | ((uint32_t)(word) << 3))

#define BOL_GEN_ADDR(lane, gen, word) \
  BOL_TABLE_ADDR(lane, BOL_TABLE_GENERATOR, gen, 7, word)
#define BOL_CHECK_ADDR(lane, check, word) \
  BOL_TABLE_ADDR(lane, BOL_TABLE_CHECK, check, 6, word)
#define BOL_QUBIT_ADDR(lane, qubit, word) \
  BOL_TABLE_ADDR(lane, BOL_TABLE_QUBIT, qubit, 5, word)

#define BOL_EXT_ADDR(lane, sub, entry) \
  (((uint32_t)(lane) << 20) | ((uint32_t)BOL_TABLE_EXTENDED << 18) | \
   ((uint32_t)(sub) << 16) | ((uint32_t)(entry) << 3))

#define BOL_SUB_PLACEMENT 0u
#define BOL_SUB_SCHEDULE 1u
#define BOL_SUB_LOGICAL 2u
#define BOL_PLACEMENT_ADDR(lane, slot) BOL_EXT_ADDR(lane, BOL_SUB_PLACEMENT, slot)
#define BOL_SCHEDULE_ADDR(lane, proc, beat) \
  BOL_EXT_ADDR(lane, BOL_SUB_SCHEDULE, ((uint32_t)(proc) << 8) | (uint32_t)(beat))

/* Logical mask word: bit i of word w is operator 64 * w + i */
#define BOL_LOGICAL_WORDS 4u
#define BOL_LOGICAL_ADDR(lane, qubit, word) \
  BOL_EXT_ADDR(lane, BOL_SUB_LOGICAL, ((uint32_t)(qubit) << 2) | ((uint32_t)(word) & 0x3u))

/* BP placement word: the qubit held in a slot */
#define BOL_PLACEMENT_WORD(qubit) ((uint64_t)0x8000u | ((uint64_t)(qubit) & 0x7FFu))

/* BP schedule word of one processor at one beat */
#define BOL_SCHED_PORT(k, row, offset) \
  (((uint64_t)0x800u | (((uint64_t)(row) & 0xFu) << 5) | ((uint64_t)(offset) & 0x1Fu)) \
   << (12u * (k)))
#define BOL_SCHED_CHECK(check) (((uint64_t)(check) & 0x3FFu) << 48)
#define BOL_SCHED_FIRST ((uint64_t)1u << 60)
#define BOL_SCHED_LAST ((uint64_t)1u << 61)

#define BOL_GEN_WORDS 11u
#define BOL_CHECK_WORDS 5u
#define BOL_QUBIT_WORDS 3u

/* Correction stream */
#define BOL_BEAT_CORRECTION 0u
#define BOL_BEAT_STATUS 1u
#define BOL_BEAT_READOUT 2u
#define BOL_TUSER_KIND(u) ((u) & 0x3u)
#define BOL_TUSER_LANE(u) (((u) >> 2) & 0x1u)

#define BOL_SLOT_VALID(beat, s) ((((beat) >> (16u * (s))) >> 15) & 0x1u)
#define BOL_SLOT_QUBIT(beat, s) (((beat) >> (16u * (s))) & 0x7FFu)

/* Parity beat j of a lane: bit i is the parity of operator 64 * j + i */
#define BOL_PARITY_BEATS(k) (((uint32_t)(k) + 63u) / 64u)
#define BOL_PARITY_BIT(beat, i) ((uint32_t)(((beat) >> (i)) & 0x1u))

/* Status beat fields */
#define BOL_STATUS_ROUND(b) ((uint32_t)((b) & 0xFFFFu))
#define BOL_STATUS_FLIPS(b) ((uint32_t)(((b) >> 16) & 0x7FFu))
#define BOL_STATUS_BP_ITERATIONS(b) ((uint32_t)(((b) >> 27) & 0x1Fu))
#define BOL_STATUS_SEEDED(b) ((uint32_t)(((b) >> 32) & 0xFFFu))
#define BOL_STATUS_CYCLES(b) ((uint32_t)(((b) >> 44) & 0xFFFFu))
#define BOL_STATUS_STOP(b) ((uint32_t)(((b) >> 60) & 0xFu))

/* Stop codes */
#define BOL_STOP_ZERO 0u
#define BOL_STOP_CONVERGED 1u
#define BOL_STOP_FLIP_CAP 2u
#define BOL_STOP_DEADLINE 3u
#define BOL_STOP_FRAMING 4u
#define BOL_STOP_NO_CODE 5u
#define BOL_STOP_BP_FAULT 6u
#define BOL_STOP_READOUT_LIMIT 7u

#endif
