/* Kullu-AVC register map */
#ifndef KUL_REGS_H
#define KUL_REGS_H

#define KUL_ID_ENC   0x4B410100u
#define KUL_ID_INTRA 0x4B410180u

/* Offsets */
#define KUL_ID              0x000u
#define KUL_CTRL            0x004u
#define KUL_STATUS          0x008u
#define KUL_IRQ_STATUS      0x00Cu
#define KUL_IRQ_ENABLE      0x010u
#define KUL_ERROR           0x014u
#define KUL_PIC_SIZE        0x020u
#define KUL_SRC_PITCH       0x024u
#define KUL_RC_CTRL         0x028u
#define KUL_BITRATE         0x02Cu
#define KUL_CPB_SIZE        0x030u
#define KUL_FRAME_RATE      0x034u
#define KUL_SLICE_MAX       0x038u
#define KUL_DEBLOCK         0x03Cu
#define KUL_SRC_LUMA_LO     0x040u
#define KUL_SRC_LUMA_HI     0x044u
#define KUL_SRC_CHROMA_LO   0x048u
#define KUL_SRC_CHROMA_HI   0x04Cu
#define KUL_RECON_LO        0x050u
#define KUL_RECON_HI        0x054u
#define KUL_REF_LO          0x058u
#define KUL_REF_HI          0x05Cu
#define KUL_FRAME_CTRL      0x060u
#define KUL_RING_BASE_LO    0x070u
#define KUL_RING_BASE_HI    0x074u
#define KUL_RING_SIZE       0x078u
#define KUL_RING_WR_PTR     0x07Cu
#define KUL_RING_RD_PTR     0x080u
#define KUL_DONE_BYTES      0x090u
#define KUL_DONE_OFFSET     0x094u
#define KUL_DONE_INFO       0x098u
#define KUL_PERF_CYCLES     0x0A0u
#define KUL_PERF_MBS        0x0A4u
/* 0x0AC to 0x0C8 read as 0 in the intra build */
#define KUL_PERF_SRC_STALL  0x0ACu
#define KUL_PERF_RING_STALL 0x0B0u
#define KUL_PERF_WIN_STALL  0x0B4u
#define KUL_RING_THRESHOLD  0x0C0u
#define KUL_SLICE_END_PTR   0x0C4u
#define KUL_SLICE_COUNT     0x0C8u

/* Reset values */
#define KUL_STATUS_RESET     0x00000004u
#define KUL_RC_CTRL_RESET    0x04330000u
#define KUL_FRAME_RATE_RESET 0x0001001Eu
#define KUL_FRAME_CTRL_RESET 0x00001A00u

/* CTRL */
#define KUL_CTRL_PUSH   (1u << 0)
#define KUL_CTRL_ABORT  (1u << 1)
#define KUL_CTRL_RESUME (1u << 2)

/* STATUS */
#define KUL_STATUS_BUSY           (1u << 0)
#define KUL_STATUS_HALTED         (1u << 1)
#define KUL_STATUS_IDR_REQUIRED   (1u << 2)
#define KUL_STATUS_CMD_COUNT_SHIFT  4
#define KUL_STATUS_CMD_COUNT_MASK   (0x7u << KUL_STATUS_CMD_COUNT_SHIFT)
#define KUL_STATUS_DONE_COUNT_SHIFT 8
#define KUL_STATUS_DONE_COUNT_MASK  (0x7u << KUL_STATUS_DONE_COUNT_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define KUL_IRQ_PIC_DONE      (1u << 0)
#define KUL_IRQ_CPB_UNDERFLOW (1u << 1)
#define KUL_IRQ_DMA_ERROR     (1u << 2)
#define KUL_IRQ_CMD_ERROR     (1u << 3)
#define KUL_IRQ_ABORTED       (1u << 4)
#define KUL_IRQ_SLICE_DONE    (1u << 5)
#define KUL_IRQ_RING_LEVEL    (1u << 6)
#define KUL_IRQ_ALL           0x7Fu

/* ERROR */
#define KUL_ERROR_UNMAPPED    (1u << 0)
#define KUL_ERROR_QUEUE_FULL  (1u << 1)
#define KUL_ERROR_INVALID_CMD (1u << 2)
#define KUL_ERROR_SEQ_CHANGE  (1u << 3)
#define KUL_ERROR_NOT_IDR     (1u << 4)
#define KUL_ERROR_RING_BUSY   (1u << 5)
#define KUL_ERROR_ALL         0x3Fu

/* PIC_SIZE, in pixels */
#define KUL_PIC_SIZE_WIDTH_SHIFT  0
#define KUL_PIC_SIZE_WIDTH_MASK   (0x1FFFu << KUL_PIC_SIZE_WIDTH_SHIFT)
#define KUL_PIC_SIZE_HEIGHT_SHIFT 16
#define KUL_PIC_SIZE_HEIGHT_MASK  (0xFFFu << KUL_PIC_SIZE_HEIGHT_SHIFT)

/* SRC_PITCH, in bytes */
#define KUL_SRC_PITCH_LUMA_SHIFT   0
#define KUL_SRC_PITCH_LUMA_MASK    (0xFFFFu << KUL_SRC_PITCH_LUMA_SHIFT)
#define KUL_SRC_PITCH_CHROMA_SHIFT 16
#define KUL_SRC_PITCH_CHROMA_MASK  (0xFFFFu << KUL_SRC_PITCH_CHROMA_SHIFT)

/* RC_CTRL */
#define KUL_RC_CTRL_ENABLE        (1u << 0)
#define KUL_RC_CTRL_QP_MIN_SHIFT  8
#define KUL_RC_CTRL_QP_MIN_MASK   (0x3Fu << KUL_RC_CTRL_QP_MIN_SHIFT)
#define KUL_RC_CTRL_QP_MAX_SHIFT  16
#define KUL_RC_CTRL_QP_MAX_MASK   (0x3Fu << KUL_RC_CTRL_QP_MAX_SHIFT)
#define KUL_RC_CTRL_QP_STEP_SHIFT 24
#define KUL_RC_CTRL_QP_STEP_MASK  (0xFu << KUL_RC_CTRL_QP_STEP_SHIFT)

/* FRAME_RATE */
#define KUL_FRAME_RATE_NUM_SHIFT 0
#define KUL_FRAME_RATE_NUM_MASK  (0xFFFFu << KUL_FRAME_RATE_NUM_SHIFT)
#define KUL_FRAME_RATE_DEN_SHIFT 16
#define KUL_FRAME_RATE_DEN_MASK  (0xFFFFu << KUL_FRAME_RATE_DEN_SHIFT)

/* SLICE_MAX: 0 for one slice a picture, otherwise at least KUL_SLICE_MAX_MIN (frame
   encoder only) */
#define KUL_SLICE_MAX_BYTES_MASK 0xFFFFu
#define KUL_SLICE_MAX_MIN        640u

/* Intra build: coded width at least two macroblocks, width a multiple of 4 pixels */
#define KUL_INTRA_MIN_WIDTH_MBS  2u
#define KUL_INTRA_WIDTH_ALIGN    4u

/* An IDR command with rate control on needs 3 * (16 * mbs + 1024) <= 2 * (CPB_SIZE >> 1) */
#define KUL_CPB_MIN_BITS(mbs)    (3u * (16u * (mbs) + 1024u))

/* DEBLOCK, offsets are two's complement in their fields */
#define KUL_DEBLOCK_DISABLE                 (1u << 0)
#define KUL_DEBLOCK_ALPHA_DIV2_SHIFT        4
#define KUL_DEBLOCK_ALPHA_DIV2_MASK         (0xFu << KUL_DEBLOCK_ALPHA_DIV2_SHIFT)
#define KUL_DEBLOCK_BETA_DIV2_SHIFT         8
#define KUL_DEBLOCK_BETA_DIV2_MASK          (0xFu << KUL_DEBLOCK_BETA_DIV2_SHIFT)
#define KUL_DEBLOCK_CHROMA_QP_OFFSET_SHIFT  16
#define KUL_DEBLOCK_CHROMA_QP_OFFSET_MASK   (0x1Fu << KUL_DEBLOCK_CHROMA_QP_OFFSET_SHIFT)

/* Upper address words */
#define KUL_ADDR_HI_MASK 0xFFu

/* FRAME_CTRL */
#define KUL_FRAME_CTRL_IDR           (1u << 0)
#define KUL_FRAME_CTRL_QP_SHIFT      8
#define KUL_FRAME_CTRL_QP_MASK       (0x3Fu << KUL_FRAME_CTRL_QP_SHIFT)
#define KUL_FRAME_CTRL_SRC_TAG_SHIFT 16
#define KUL_FRAME_CTRL_SRC_TAG_MASK  (0xFu << KUL_FRAME_CTRL_SRC_TAG_SHIFT)

/* DONE_INFO */
#define KUL_DONE_INFO_STATUS_SHIFT    0
#define KUL_DONE_INFO_STATUS_MASK     (0x3u << KUL_DONE_INFO_STATUS_SHIFT)
#define KUL_DONE_INFO_CPB_UNDERFLOW   (1u << 2)
#define KUL_DONE_INFO_AVG_QP_SHIFT    8
#define KUL_DONE_INFO_AVG_QP_MASK     (0x3Fu << KUL_DONE_INFO_AVG_QP_SHIFT)
#define KUL_DONE_INFO_VALID           (1u << 31)

#define KUL_DONE_STATUS_OK        0u
#define KUL_DONE_STATUS_DMA_ERROR 1u
#define KUL_DONE_STATUS_ABORTED   2u
#define KUL_DONE_STATUS_DISCARDED 3u

/* SLICE_COUNT */
#define KUL_SLICE_COUNT_MASK 0xFFFFu

/* RING_THRESHOLD: 0 turns RING_LEVEL off. The stall counters clear on a write of any value. */
#define KUL_RING_THRESHOLD_OFF 0u

/* Queue depths */
#define KUL_CMD_QUEUE_DEPTH  4u
#define KUL_DONE_QUEUE_DEPTH 4u

#endif
