#ifndef PCP_REGS_H
#define PCP_REGS_H

#include <stdint.h>

/* register offsets, 32-bit registers on the AXI4-Lite port */
#define PCP_ID                0x000u
#define PCP_VERSION           0x004u
#define PCP_CAP               0x008u
#define PCP_CTRL              0x010u
#define PCP_CMD               0x014u
#define PCP_STATUS            0x018u
#define PCP_DEC_ABORT         0x020u
#define PCP_ENC_ABORT         0x024u
#define PCP_IRQ_STATUS        0x030u
#define PCP_IRQ_ENABLE        0x034u
#define PCP_COALESCE_COUNT    0x038u
#define PCP_COALESCE_TIMEOUT  0x03Cu

#define PCP_DEC_RING          0x040u
#define PCP_ENC_RING          0x060u
#define PCP_CPL_RING          0x080u

/* ring register block, added to a ring base */
#define PCP_RING_BASE_LO      0x00u
#define PCP_RING_BASE_HI      0x04u
#define PCP_RING_SIZE_LOG2    0x08u
#define PCP_RING_PROD         0x0Cu
#define PCP_RING_CONS         0x10u

#define PCP_ID_VALUE          0x50435031u
#define PCP_VERSION_VALUE     0x00010002u

/* CAP */
#define PCP_CAP_LANES_MASK        0x000000FFu
#define PCP_CAP_N_MAX_LOG2_SHIFT  8
#define PCP_CAP_N_MAX_LOG2_MASK   0x00000F00u
#define PCP_CAP_L_MAX_LOG2_SHIFT  12
#define PCP_CAP_L_MAX_LOG2_MASK   0x0000F000u
#define PCP_CAP_LIST_EN           (1u << 16)
#define PCP_CAP_COMBINE_EN        (1u << 17)
#define PCP_CAP_CHASE_EN          (1u << 18)
#define PCP_CAP_PACK_DEC_EN       (1u << 19)
#define PCP_CAP_PACK_ENC_EN       (1u << 20)

/* CTRL */
#define PCP_CTRL_DEC_EN       (1u << 0)
#define PCP_CTRL_ENC_EN       (1u << 1)
#define PCP_CTRL_CPL_EN       (1u << 2)
#define PCP_CTRL_STOP         (1u << 4)
#define PCP_CTRL_PACK_EN      (1u << 5)

/* CMD, write only, reads as zero */
#define PCP_CMD_PROFILE_FLUSH (1u << 0)

/* STATUS */
#define PCP_STATUS_IDLE       (1u << 0)
#define PCP_STATUS_DEC_HALT   (1u << 1)
#define PCP_STATUS_ENC_HALT   (1u << 2)
#define PCP_STATUS_CPL_HALT   (1u << 3)

/* DEC_ABORT and ENC_ABORT: ring index of the job in bits 15:0 */
#define PCP_ABORT_INDEX_MASK  0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define PCP_IRQ_CPL           (1u << 0)
#define PCP_IRQ_DEC_RING_ERR  (1u << 1)
#define PCP_IRQ_ENC_RING_ERR  (1u << 2)
#define PCP_IRQ_CPL_RING_ERR  (1u << 3)

/* COALESCE_COUNT: records per CPL cause, 0 and 1 for every record */
#define PCP_COALESCE_COUNT_MASK 0x0000FFFFu

/* ring sizes */
#define PCP_RING_SIZE_LOG2_MAX 15u

/* largest LIST_SIZE, and log2 of the largest N of a list job */
#define PCP_LIST_SIZE_MAX     32u
#define PCP_LIST_N_MAX_LOG2   12u

/* descriptor, 64 bytes, little endian */
#define PCP_DESC_BYTES        64u
#define PCP_DESC_TAG          0x00u
#define PCP_DESC_N_LOG2       0x04u
#define PCP_DESC_LIST_SIZE    0x05u
#define PCP_DESC_FLAGS        0x06u
#define PCP_DESC_K            0x08u
#define PCP_DESC_E            0x0Au
#define PCP_DESC_CRC_LEN      0x0Cu
#define PCP_DESC_FRAMES       0x0Du
#define PCP_DESC_PROFILE_ID   0x0Eu
#define PCP_DESC_CRC_POLY     0x10u
#define PCP_DESC_CRC_INIT     0x14u
#define PCP_DESC_MASK_ADDR    0x18u
#define PCP_DESC_IN_ADDR      0x20u
#define PCP_DESC_OUT_ADDR     0x28u
#define PCP_DESC_COMB_ADDR    0x30u

#define PCP_FLAG_ADAPTIVE     (1u << 0)
#define PCP_FLAG_OUT_CODEWORD (1u << 1)
#define PCP_FLAG_COMBINE      (1u << 2)
#define PCP_FLAG_PUNCTURE     (1u << 3)
#define PCP_FLAG_IN_SG        (1u << 4)
#define PCP_FLAG_OUT_SG       (1u << 5)
#define PCP_FLAG_COMB_SG      (1u << 6)
#define PCP_FLAG_CHASE_T_SHIFT 7
#define PCP_FLAG_CHASE_T_MASK  0x0380u
#define PCP_FLAG_CHASE_P_SHIFT 10
#define PCP_FLAG_CHASE_P_MASK  0xFC00u
#define PCP_FLAGS_DEC_VALID   0xFFFFu
#define PCP_FLAGS_ENC_VALID   0x0038u

/* FRAMES holds the frame count less one, read only while PACK_EN is set */
#define PCP_FRAMES_MAX        32u

/* completion record, 32 bytes, little endian */
#define PCP_CPL_BYTES         32u
#define PCP_CPL_TAG           0x00u
#define PCP_CPL_STATUS        0x04u
#define PCP_CPL_TYPE          0x05u
#define PCP_CPL_FLAGS         0x06u
#define PCP_CPL_LIST_USED     0x07u
#define PCP_CPL_ATTEMPTS      0x08u
#define PCP_CPL_CHASE         0x09u
#define PCP_CPL_RING_INDEX    0x0Au
#define PCP_CPL_CYCLES        0x0Cu
#define PCP_CPL_SELECT_CYCLES 0x10u
#define PCP_CPL_CRC_PASS      0x14u

#define PCP_CPL_FLAG_CRC_OK         (1u << 0)
#define PCP_CPL_FLAG_COMB_UNDEFINED (1u << 1)
#define PCP_CPL_FLAG_COMB_WRITTEN   (1u << 2)

#define PCP_CPL_CHASE_PATTERN_MASK  0x3Fu
#define PCP_CPL_CHASE_PASSED        (1u << 6)
#define PCP_CPL_CHASE_RAN           (1u << 7)
#define PCP_CHASE_T_MAX             6u
#define PCP_ATTEMPTS_MAX            66u

#define PCP_TYPE_DECODE       0u
#define PCP_TYPE_ENCODE       1u

#define PCP_ST_OK             0u
#define PCP_ST_INVALID        1u
#define PCP_ST_UNSUPPORTED    2u
#define PCP_ST_DMA_ERROR      3u
#define PCP_ST_SG_ERROR       4u
#define PCP_ST_ABORTED        5u

/* scatter-list entry, 16 bytes, little endian */
#define PCP_SG_BYTES          16u
#define PCP_SG_ADDR           0x00u
#define PCP_SG_LEN            0x08u
#define PCP_SG_FLAGS          0x0Cu
#define PCP_SG_LAST           (1u << 0)

#endif
