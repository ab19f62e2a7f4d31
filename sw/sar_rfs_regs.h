#ifndef SAR_RFS_REGS_H
#define SAR_RFS_REGS_H

#include <stdint.h>

/* register offsets */
#define SAR_RFS_ID_OFFSET 0x0000u
#define SAR_RFS_CTRL_OFFSET 0x0004u
#define SAR_RFS_STATUS_OFFSET 0x0008u
#define SAR_RFS_ENTRY_OFFSET 0x000Cu
#define SAR_RFS_TIMEOUT_OFFSET 0x0010u
#define SAR_RFS_IRQ_ENABLE_OFFSET 0x0014u
#define SAR_RFS_IRQ_STATUS_OFFSET 0x0018u
#define SAR_RFS_HALT_TIME_LO_OFFSET 0x001Cu
#define SAR_RFS_HALT_TIME_HI_OFFSET 0x0020u
#define SAR_RFS_SENT_X_OFFSET 0x0024u
#define SAR_RFS_COVERED_X_OFFSET 0x0028u
#define SAR_RFS_SENT_Z_OFFSET 0x002Cu
#define SAR_RFS_COVERED_Z_OFFSET 0x0030u
#define SAR_RFS_CNT_EVENTS_OFFSET 0x0040u
#define SAR_RFS_CNT_LATE_OFFSET 0x0044u
#define SAR_RFS_CNT_IQ_OFFSET 0x0048u
#define SAR_RFS_CNT_IQ_DROP_OFFSET 0x004Cu
#define SAR_RFS_CNT_DUPLICATE_OFFSET 0x0050u
#define SAR_RFS_CNT_MISSING_OFFSET 0x0054u
#define SAR_RFS_CNT_ROUNDS_X_OFFSET 0x0058u
#define SAR_RFS_CNT_ROUNDS_Z_OFFSET 0x005Cu
#define SAR_RFS_CNT_OVERRUN_OFFSET 0x0060u
#define SAR_RFS_CNT_RECORDS_X_OFFSET 0x0064u
#define SAR_RFS_CNT_RECORDS_Z_OFFSET 0x0068u
#define SAR_RFS_CNT_FAILED_OFFSET 0x006Cu
#define SAR_RFS_CNT_OFFSET(index) (0x0040u + 4u * (unsigned)(index))
#define SAR_RFS_FRAME_X_OFFSET(word) (0x0080u + 4u * (unsigned)(word))
#define SAR_RFS_FRAME_Z_OFFSET(word) (0x00A0u + 4u * (unsigned)(word))
#define SAR_RFS_GROUP_OFFSET(group, word) \
    (0x0100u + 0x40u * (unsigned)(group) + 4u * (unsigned)(word))
#define SAR_RFS_TABLE_WEIGHTS_OFFSET(qubit) (0x1000u + 8u * (unsigned)(qubit))
#define SAR_RFS_TABLE_THRESHOLD_OFFSET(qubit) (0x1004u + 8u * (unsigned)(qubit))
#define SAR_RFS_PROGRAM_LO_OFFSET(addr) (0x8000u + 8u * (unsigned)(addr))
#define SAR_RFS_PROGRAM_HI_OFFSET(addr) (0x8004u + 8u * (unsigned)(addr))

/* sizes */
#define SAR_RFS_QUBITS 337u
#define SAR_RFS_DATA_QUBITS 169u
#define SAR_RFS_CHECKS 84u
#define SAR_RFS_X_CHECK_BASE 169u
#define SAR_RFS_Z_CHECK_BASE 253u
#define SAR_RFS_PORTS 16u
#define SAR_RFS_PORT_DEPTH 8u
#define SAR_RFS_PROGRAM_DEPTH 4096u
#define SAR_RFS_REGISTERS 8u
#define SAR_RFS_GROUPS 4u
#define SAR_RFS_GROUP_WORDS 11u
#define SAR_RFS_FRAME_WORDS 6u
#define SAR_RFS_COUNTERS 12u
#define SAR_RFS_LEAD 4u
#define SAR_RFS_HORIZON 16384u
#define SAR_RFS_RESULT_LATENCY 6u

/* reset values */
#define SAR_RFS_ID_RESET 0x52465331u
#define SAR_RFS_REG_RESET 0x00000000u
#define SAR_RFS_COUNTER_MAX 0xFFFFFFFFu

/* CTRL; START, STOP and the clears act when written with 1 and read 0 */
#define SAR_RFS_CTRL_START_SHIFT 0u
#define SAR_RFS_CTRL_START_MASK 0x00000001u
#define SAR_RFS_CTRL_STOP_SHIFT 1u
#define SAR_RFS_CTRL_STOP_MASK 0x00000002u
#define SAR_RFS_CTRL_ARM_SHIFT 2u
#define SAR_RFS_CTRL_ARM_MASK 0x00000004u
#define SAR_RFS_CTRL_READOUT_EN_SHIFT 3u
#define SAR_RFS_CTRL_READOUT_EN_MASK 0x00000008u
#define SAR_RFS_CTRL_CLEAR_ERRORS_SHIFT 4u
#define SAR_RFS_CTRL_CLEAR_ERRORS_MASK 0x00000010u
#define SAR_RFS_CTRL_FRAME_CLEAR_SHIFT 5u
#define SAR_RFS_CTRL_FRAME_CLEAR_MASK 0x00000020u
#define SAR_RFS_CTRL_COUNTER_CLEAR_SHIFT 6u
#define SAR_RFS_CTRL_COUNTER_CLEAR_MASK 0x00000040u

/* STATUS; PC is defined while the core is stopped */
#define SAR_RFS_STATUS_STATE_SHIFT 0u
#define SAR_RFS_STATUS_STATE_MASK 0x00000003u
#define SAR_RFS_STATUS_CAUSE_SHIFT 4u
#define SAR_RFS_STATUS_CAUSE_MASK 0x00000070u
#define SAR_RFS_STATUS_FRAME_CURRENT_SHIFT 8u
#define SAR_RFS_STATUS_FRAME_CURRENT_MASK 0x00000100u
#define SAR_RFS_STATUS_FRAME_INVALID_SHIFT 9u
#define SAR_RFS_STATUS_FRAME_INVALID_MASK 0x00000200u
#define SAR_RFS_STATUS_PC_SHIFT 16u
#define SAR_RFS_STATUS_PC_MASK 0x1FFF0000u

/* core states */
#define SAR_RFS_STATE_STOPPED 0u
#define SAR_RFS_STATE_RUNNING 1u
#define SAR_RFS_STATE_DRAINING 2u

/* halt causes */
#define SAR_RFS_CAUSE_NONE 0u
#define SAR_RFS_CAUSE_HALT 1u
#define SAR_RFS_CAUSE_LATE 2u
#define SAR_RFS_CAUSE_TIMEOUT 3u
#define SAR_RFS_CAUSE_FRAME 4u
#define SAR_RFS_CAUSE_ILLEGAL 5u
#define SAR_RFS_CAUSE_ADDRESS 6u
#define SAR_RFS_CAUSE_STOP 7u

/* ENTRY, TIMEOUT and HALT_TIME_HI */
#define SAR_RFS_ENTRY_MASK 0x00000FFFu
#define SAR_RFS_TIMEOUT_NONE 0u
#define SAR_RFS_HALT_TIME_HI_MASK 0x0000FFFFu

/* IRQ_ENABLE and IRQ_STATUS; status bits are sticky, write 1 to clear */
#define SAR_RFS_IRQ_DONE 0x00000001u
#define SAR_RFS_IRQ_ERROR 0x00000002u
#define SAR_RFS_IRQ_OVERRUN 0x00000004u
#define SAR_RFS_IRQ_INVALID 0x00000008u
#define SAR_RFS_IRQ_DROP 0x00000010u
#define SAR_RFS_IRQ_MISSING 0x00000020u
#define SAR_RFS_IRQ_DUPLICATE 0x00000040u
#define SAR_RFS_IRQ_FAILED 0x00000080u
#define SAR_RFS_IRQ_ALL 0x000000FFu

/* counters in register order */
#define SAR_RFS_CNT_EVENTS 0u
#define SAR_RFS_CNT_LATE 1u
#define SAR_RFS_CNT_IQ 2u
#define SAR_RFS_CNT_IQ_DROP 3u
#define SAR_RFS_CNT_DUPLICATE 4u
#define SAR_RFS_CNT_MISSING 5u
#define SAR_RFS_CNT_ROUNDS_X 6u
#define SAR_RFS_CNT_ROUNDS_Z 7u
#define SAR_RFS_CNT_OVERRUN 8u
#define SAR_RFS_CNT_RECORDS_X 9u
#define SAR_RFS_CNT_RECORDS_Z 10u
#define SAR_RFS_CNT_FAILED 11u

/* TABLE, weights word of qubit q */
#define SAR_RFS_TABLE_WI_SHIFT 0u
#define SAR_RFS_TABLE_WI_MASK 0x0000FFFFu
#define SAR_RFS_TABLE_WQ_SHIFT 16u
#define SAR_RFS_TABLE_WQ_MASK 0xFFFF0000u

/* GROUP word 10 holds bits 336:320 */
#define SAR_RFS_GROUP_LAST_WORD_MASK 0x0001FFFFu

/* IQ beat */
#define SAR_RFS_IQ_QUBIT_SHIFT 0u
#define SAR_RFS_IQ_I_SHIFT 32u
#define SAR_RFS_IQ_Q_SHIFT 48u

/* instruction opcodes, bits 63:60 */
#define SAR_RFS_OP_EVENT 1u
#define SAR_RFS_OP_WAIT 2u
#define SAR_RFS_OP_ROUND 3u
#define SAR_RFS_OP_BRANCH 4u
#define SAR_RFS_OP_SET 5u
#define SAR_RFS_OP_LOOP 6u
#define SAR_RFS_OP_SYNC 7u
#define SAR_RFS_OP_FRAME_CLEAR 8u
#define SAR_RFS_OP_HALT 9u

/* BRANCH conditions and frame selects */
#define SAR_RFS_COND_QUBIT 0u
#define SAR_RFS_COND_GROUP 1u
#define SAR_RFS_COND_REGISTER 2u
#define SAR_RFS_COND_TRIGGER 3u
#define SAR_RFS_COND_ALWAYS 4u
#define SAR_RFS_FRAME_NONE 0u
#define SAR_RFS_FRAME_X 1u
#define SAR_RFS_FRAME_Z 2u

/* SYNC sources */
#define SAR_RFS_SYNC_TRIGGER 0u
#define SAR_RFS_SYNC_FRAME 1u

/* instruction fields, as bit positions in the 64-bit word */
#define SAR_RFS_INSN_OPCODE_SHIFT 60u
#define SAR_RFS_INSN_DELAY_SHIFT 0u
#define SAR_RFS_INSN_DELAY_MASK 0x000000000000FFFFull
#define SAR_RFS_INSN_WAIT_DELAY_MASK 0x00000000FFFFFFFFull
#define SAR_RFS_INSN_PORT_SHIFT 56u
#define SAR_RFS_INSN_CODE_SHIFT 48u
#define SAR_RFS_INSN_MASK_SHIFT 16u
#define SAR_RFS_INSN_ROUND_X_SHIFT 59u
#define SAR_RFS_INSN_ROUND_Z_SHIFT 58u
#define SAR_RFS_INSN_ROUND_FINAL_SHIFT 57u
#define SAR_RFS_INSN_ROUND_DATA_SHIFT 56u
#define SAR_RFS_INSN_COND_SHIFT 57u
#define SAR_RFS_INSN_INVERT_SHIFT 56u
#define SAR_RFS_INSN_ASAP_SHIFT 55u
#define SAR_RFS_INSN_FRAME_SHIFT 53u
#define SAR_RFS_INSN_OPERAND_SHIFT 32u
#define SAR_RFS_INSN_TARGET_SHIFT 16u
#define SAR_RFS_INSN_REGISTER_SHIFT 56u
#define SAR_RFS_INSN_VALUE_SHIFT 16u
#define SAR_RFS_INSN_SOURCE_SHIFT 59u

static inline uint64_t sar_rfs_field(uint64_t value, unsigned shift, unsigned width)
{
    return (value & ((UINT64_C(1) << width) - 1u)) << shift;
}

static inline uint64_t sar_rfs_op(unsigned opcode, uint16_t delay)
{
    return sar_rfs_field(opcode, SAR_RFS_INSN_OPCODE_SHIFT, 4u) |
           sar_rfs_field(delay, SAR_RFS_INSN_DELAY_SHIFT, 16u);
}

static inline uint64_t sar_rfs_insn_event(unsigned port, uint32_t mask, uint8_t code,
                                          uint16_t delay)
{
    return sar_rfs_op(SAR_RFS_OP_EVENT, delay) |
           sar_rfs_field(port, SAR_RFS_INSN_PORT_SHIFT, 4u) |
           sar_rfs_field(code, SAR_RFS_INSN_CODE_SHIFT, 8u) |
           sar_rfs_field(mask, SAR_RFS_INSN_MASK_SHIFT, 32u);
}

static inline uint64_t sar_rfs_insn_wait(uint32_t delay)
{
    return sar_rfs_field(SAR_RFS_OP_WAIT, SAR_RFS_INSN_OPCODE_SHIFT, 4u) |
           sar_rfs_field(delay, SAR_RFS_INSN_DELAY_SHIFT, 32u);
}

static inline uint64_t sar_rfs_insn_round(int x_type, int z_type, int final_round, int from_data,
                                          uint16_t delay)
{
    return sar_rfs_op(SAR_RFS_OP_ROUND, delay) |
           sar_rfs_field(x_type != 0, SAR_RFS_INSN_ROUND_X_SHIFT, 1u) |
           sar_rfs_field(z_type != 0, SAR_RFS_INSN_ROUND_Z_SHIFT, 1u) |
           sar_rfs_field(final_round != 0, SAR_RFS_INSN_ROUND_FINAL_SHIFT, 1u) |
           sar_rfs_field(from_data != 0, SAR_RFS_INSN_ROUND_DATA_SHIFT, 1u);
}

static inline uint64_t sar_rfs_insn_branch(unsigned cond, unsigned operand, int invert, int asap,
                                           unsigned frame, unsigned target, uint16_t delay)
{
    return sar_rfs_op(SAR_RFS_OP_BRANCH, delay) |
           sar_rfs_field(cond, SAR_RFS_INSN_COND_SHIFT, 3u) |
           sar_rfs_field(invert != 0, SAR_RFS_INSN_INVERT_SHIFT, 1u) |
           sar_rfs_field(asap != 0, SAR_RFS_INSN_ASAP_SHIFT, 1u) |
           sar_rfs_field(frame, SAR_RFS_INSN_FRAME_SHIFT, 2u) |
           sar_rfs_field(operand, SAR_RFS_INSN_OPERAND_SHIFT, 9u) |
           sar_rfs_field(target, SAR_RFS_INSN_TARGET_SHIFT, 12u);
}

static inline uint64_t sar_rfs_insn_set(unsigned reg, uint16_t value, uint16_t delay)
{
    return sar_rfs_op(SAR_RFS_OP_SET, delay) |
           sar_rfs_field(reg, SAR_RFS_INSN_REGISTER_SHIFT, 3u) |
           sar_rfs_field(value, SAR_RFS_INSN_VALUE_SHIFT, 16u);
}

static inline uint64_t sar_rfs_insn_loop(unsigned reg, unsigned target, uint16_t delay)
{
    return sar_rfs_op(SAR_RFS_OP_LOOP, delay) |
           sar_rfs_field(reg, SAR_RFS_INSN_REGISTER_SHIFT, 3u) |
           sar_rfs_field(target, SAR_RFS_INSN_TARGET_SHIFT, 12u);
}

static inline uint64_t sar_rfs_insn_sync(unsigned source, int asap, uint16_t delay)
{
    return sar_rfs_op(SAR_RFS_OP_SYNC, delay) |
           sar_rfs_field(source, SAR_RFS_INSN_SOURCE_SHIFT, 1u) |
           sar_rfs_field(asap != 0, SAR_RFS_INSN_ASAP_SHIFT, 1u);
}

static inline uint64_t sar_rfs_insn_frame_clear(uint16_t delay)
{
    return sar_rfs_op(SAR_RFS_OP_FRAME_CLEAR, delay);
}

static inline uint64_t sar_rfs_insn_halt(uint16_t delay)
{
    return sar_rfs_op(SAR_RFS_OP_HALT, delay);
}

#endif
