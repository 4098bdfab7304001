#ifndef BNC_REGS_H
#define BNC_REGS_H

#include <stdint.h>

#define BNC_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define BNC_FIELD_PUT(value, name) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* register offsets */
#define BNC_ID                 0x0000u
#define BNC_CTRL               0x0004u
#define BNC_STATUS             0x0008u
#define BNC_IRQ_STATUS         0x000Cu
#define BNC_IRQ_ENABLE         0x0010u
#define BNC_ERR_STATUS         0x0014u
#define BNC_CYCLE              0x0018u
#define BNC_FRAME_CFG0         0x0020u
#define BNC_FRAME_CFG1         0x0024u
#define BNC_FRAME_CFG2         0x0028u
#define BNC_FRAME_CFG3         0x002Cu
#define BNC_FRAME_COMMIT       0x0030u
#define BNC_FRAME_ARMED        0x0034u
#define BNC_FRAME_CURRENT      0x0038u
#define BNC_WATCHDOG           0x0040u
#define BNC_LATENCY            0x0044u
#define BNC_CRC_POLY           0x0048u
#define BNC_JOB_ABORT          0x004Cu
#define BNC_COMPL_THRESH       0x0050u
#define BNC_NOISE_FLOOR        0x0054u
#define BNC_CODE_CTRL          0x0058u
#define BNC_CODE_STATUS        0x005Cu
#define BNC_FRAME_DROPS        0x0060u
#define BNC_OVERFLOWS          0x0064u
#define BNC_NOISE_FRAME        0x0068u
#define BNC_NOISE_VAR          0x006Cu
#define BNC_FRAME_REFUSALS     0x0074u
#define BNC_JOB_DESC(word)     (0x0200u + 4u * (word))
#define BNC_JOB_PUSH           0x0240u
#define BNC_JOB_LEVEL          0x0244u
#define BNC_COMPL_ENTRY(word)  (0x0300u + 4u * (word))
#define BNC_COMPL_POP          0x0320u
#define BNC_COMPL_LEVEL        0x0324u

#define BNC_USER_BASE          0x0400u
#define BNC_USER_STRIDE        0x0020u
#define BNC_USER_CTRL(u)            (BNC_USER_BASE + BNC_USER_STRIDE * (u) + 0x00u)
#define BNC_USER_WINDOW_BASE_LO(u)  (BNC_USER_BASE + BNC_USER_STRIDE * (u) + 0x04u)
#define BNC_USER_WINDOW_BASE_HI(u)  (BNC_USER_BASE + BNC_USER_STRIDE * (u) + 0x08u)
#define BNC_USER_WINDOW_LIMIT_LO(u) (BNC_USER_BASE + BNC_USER_STRIDE * (u) + 0x0Cu)
#define BNC_USER_WINDOW_LIMIT_HI(u) (BNC_USER_BASE + BNC_USER_STRIDE * (u) + 0x10u)
#define BNC_USER_DECODE_BUDGET(u)   (BNC_USER_BASE + BNC_USER_STRIDE * (u) + 0x14u)
#define BNC_USER_ERRORS0(u)         (BNC_USER_BASE + BNC_USER_STRIDE * (u) + 0x18u)
#define BNC_USER_ERRORS1(u)         (BNC_USER_BASE + BNC_USER_STRIDE * (u) + 0x1Cu)
#define BNC_USER_SLOT_DROPS(u)      (0x0600u + 4u * (u))

#define BNC_CODE_BASE          0x4000u
#define BNC_CODE_STRIDE        0x0800u
#define BNC_CODE_CIRCULANT     0x0400u
#define BNC_CODE_HEADER(e, w)    (BNC_CODE_BASE + BNC_CODE_STRIDE * (e) + 4u * (w))
#define BNC_CODE_CIRC(e, n)      (BNC_CODE_BASE + BNC_CODE_STRIDE * (e) + BNC_CODE_CIRCULANT + 4u * (n))

/* reset values */
#define BNC_ID_VALUE             0x424E4301u
#define BNC_WATCHDOG_RESET       0x00040000u
#define BNC_LATENCY_RESET        0x00008400u
#define BNC_CRC_POLY_RESET       0x00864CFBu
#define BNC_COMPL_THRESH_RESET   0x00000001u
#define BNC_NOISE_FLOOR_RESET    0x00000004u
#define BNC_DECODE_BUDGET_OFF    0x00FFFFFFu

/* sizes */
#define BNC_NUM_USERS          16u
#define BNC_NUM_CODES          8u
#define BNC_JOB_QUEUE_DEPTH    16u
#define BNC_COMPL_RING_DEPTH   32u
#define BNC_JOB_TABLE_DEPTH    32u
#define BNC_NUM_CW             512u
#define BNC_DESC_WORDS         16u
#define BNC_DESC_USED_WORDS    13u  /* JOB_DESC13 to JOB_DESC15 are reserved and read as zero */
#define BNC_COMPL_WORDS        8u

/* CTRL */
#define BNC_CTRL_ENABLE_MASK   0x00000001u
#define BNC_CTRL_ENABLE_SHIFT  0

/* STATUS */
#define BNC_STATUS_ARMED       (1u << 0)
#define BNC_STATUS_STARTED     (1u << 1)
#define BNC_STATUS_JOB_FULL    (1u << 2)
#define BNC_STATUS_JOB_BUSY    (1u << 3)
#define BNC_STATUS_JOB_WAIT    (1u << 4)
#define BNC_STATUS_COMPL_FULL  (1u << 5)
#define BNC_STATUS_RECORDS_FULL (1u << 6)

/* IRQ_STATUS and IRQ_ENABLE */
#define BNC_IRQ_COMPLETION     (1u << 0)
#define BNC_IRQ_ERROR          (1u << 1)
#define BNC_IRQ_FRAME_START    (1u << 2)
#define BNC_IRQ_FRAME_END      (1u << 3)

/* ERR_STATUS */
#define BNC_ERR_COMMIT_INVALID     (1u << 0)
#define BNC_ERR_COMMIT_REFUSED     (1u << 1)
#define BNC_ERR_JOB_OVERFLOW       (1u << 2)
#define BNC_ERR_COMPL_UNDERFLOW    (1u << 3)
#define BNC_ERR_ABORT_MISS         (1u << 4)
#define BNC_ERR_CODE_WRITE_DROPPED (1u << 5)
#define BNC_ERR_CODE_REFUSED       (1u << 6)
#define BNC_ERR_FRAME_DROP         (1u << 7)
#define BNC_ERR_FRAME_CUT          (1u << 8)
#define BNC_ERR_OVERFLOW           (1u << 9)
#define BNC_ERR_CHANNEL_LOST       (1u << 10)
#define BNC_ERR_FRAME_REFUSED      (1u << 11)

/* FRAME_CFG0 to FRAME_CFG3 */
#define BNC_CFG0_FRAME_ID_MASK     0x000000FFu
#define BNC_CFG0_FRAME_ID_SHIFT    0
#define BNC_CFG0_FFT_SIZE_MASK     0x00000300u
#define BNC_CFG0_FFT_SIZE_SHIFT    8
#define BNC_CFG0_CP_LEN_MASK       0x03FF0000u
#define BNC_CFG0_CP_LEN_SHIFT      16
#define BNC_CFG1_NUM_SYMBOLS_MASK  0x0000000Fu
#define BNC_CFG1_NUM_SYMBOLS_SHIFT 0
#define BNC_CFG1_NUM_SC_MASK       0x0007FF00u
#define BNC_CFG1_NUM_SC_SHIFT      8
#define BNC_CFG1_NUM_LAYERS_MASK   0x07000000u
#define BNC_CFG1_NUM_LAYERS_SHIFT  24
#define BNC_CFG2_ZC_LENGTH_MASK    0x000007FFu
#define BNC_CFG2_ZC_LENGTH_SHIFT   0
#define BNC_CFG2_ZC_ROOT_MASK      0x07FF0000u
#define BNC_CFG2_ZC_ROOT_SHIFT     16
#define BNC_CFG3_TAP_WINDOW_MASK   0x000003FFu
#define BNC_CFG3_TAP_WINDOW_SHIFT  0

#define BNC_FFT_512   0u
#define BNC_FFT_1024  1u
#define BNC_FFT_2048  2u

/* FRAME_ARMED and FRAME_CURRENT */
#define BNC_FRAME_ID_MASK      0x000000FFu
#define BNC_FRAME_ID_SHIFT     0
#define BNC_FRAME_VALID        (1u << 31)

/* single-field registers, all at bit 0 */
#define BNC_JOB_ABORT_TAG_MASK     0x0000FFFFu
#define BNC_JOB_ABORT_TAG_SHIFT    0
#define BNC_JOB_LEVEL_MASK         0x0000001Fu
#define BNC_JOB_LEVEL_SHIFT        0
#define BNC_COMPL_THRESH_MASK      0x0000003Fu
#define BNC_COMPL_THRESH_SHIFT     0
#define BNC_COMPL_LEVEL_MASK       0x0000003Fu
#define BNC_COMPL_LEVEL_SHIFT      0
#define BNC_CRC_POLY_MASK          0x00FFFFFFu
#define BNC_CRC_POLY_SHIFT         0
#define BNC_NOISE_FLOOR_MASK       0x0000FFFFu
#define BNC_NOISE_FLOOR_SHIFT      0

/* NOISE_FRAME, and NOISE_VAR with 8 fraction bits */
#define BNC_NOISE_FRAME_ID_MASK    0x000000FFu
#define BNC_NOISE_FRAME_ID_SHIFT   0
#define BNC_NOISE_COUNT_MASK       0x0000FF00u
#define BNC_NOISE_COUNT_SHIFT      8
#define BNC_NOISE_VALID            (1u << 31)
#define BNC_NOISE_VAR_FRAC         8

/* CODE_CTRL and CODE_STATUS */
#define BNC_CODE_CTRL_ENTRY_MASK     0x00000007u
#define BNC_CODE_CTRL_ENTRY_SHIFT    0
#define BNC_CODE_CTRL_COMMAND_MASK   0x00000300u
#define BNC_CODE_CTRL_COMMAND_SHIFT  8
#define BNC_CODE_CMD_VALIDATE        1u
#define BNC_CODE_CMD_INVALIDATE      2u
#define BNC_CODE_STATUS_VALID_MASK   0x000000FFu
#define BNC_CODE_STATUS_VALID_SHIFT  0
#define BNC_CODE_STATUS_IN_USE_MASK  0x0000FF00u
#define BNC_CODE_STATUS_IN_USE_SHIFT 8
#define BNC_CODE_STATUS_RESULT_MASK  0x000F0000u
#define BNC_CODE_STATUS_RESULT_SHIFT 16

#define BNC_CODE_RESULT_OK           0u
#define BNC_CODE_RESULT_HEADER       1u
#define BNC_CODE_RESULT_COUNT        2u
#define BNC_CODE_RESULT_ORDER        3u
#define BNC_CODE_RESULT_RANGE        4u
#define BNC_CODE_RESULT_IN_USE       5u
#define BNC_CODE_RESULT_COMMAND      6u

/* code table words */
#define BNC_CODE_H0_ROWS_MASK      0x0000001Fu
#define BNC_CODE_H0_ROWS_SHIFT     0
#define BNC_CODE_H0_COLUMNS_MASK   0x00003F00u
#define BNC_CODE_H0_COLUMNS_SHIFT  8
#define BNC_CODE_H0_LIFT_MASK      0x00FF0000u
#define BNC_CODE_H0_LIFT_SHIFT     16
#define BNC_CODE_H1_NNZ_MASK       0x000001FFu
#define BNC_CODE_H1_NNZ_SHIFT      0
#define BNC_CODE_H1_MAX_ITER_MASK  0x000F0000u
#define BNC_CODE_H1_MAX_ITER_SHIFT 16
#define BNC_CODE_K0_LOW_MASK       0x00001FFFu
#define BNC_CODE_K0_LOW_SHIFT      0
#define BNC_CODE_K0_HIGH_MASK      0x1FFF0000u
#define BNC_CODE_K0_HIGH_SHIFT     16
#define BNC_CODE_CIRC_COLUMN_MASK  0x0000003Fu
#define BNC_CODE_CIRC_COLUMN_SHIFT 0
#define BNC_CODE_CIRC_ROW_MASK     0x00000F00u
#define BNC_CODE_CIRC_ROW_SHIFT    8
#define BNC_CODE_CIRC_SHIFT_MASK   0x007F0000u
#define BNC_CODE_CIRC_SHIFT_SHIFT  16

/* user table */
#define BNC_USER_ENABLE_MASK          0x00000001u
#define BNC_USER_ENABLE_SHIFT         0
#define BNC_USER_QUOTA_MASK           0x03FF0000u
#define BNC_USER_QUOTA_SHIFT          16
#define BNC_USER_ADDR_HI_MASK         0x000000FFu
#define BNC_USER_ADDR_HI_SHIFT        0
#define BNC_USER_BUDGET_MASK          0x00FFFFFFu
#define BNC_USER_BUDGET_SHIFT         0
#define BNC_USER_DECODE_FAIL_MASK     0x0000FFFFu
#define BNC_USER_DECODE_FAIL_SHIFT    0
#define BNC_USER_DROP_COUNT_MASK      0xFFFF0000u
#define BNC_USER_DROP_COUNT_SHIFT     16
#define BNC_USER_WINDOW_COUNT_MASK    0x0000FFFFu
#define BNC_USER_WINDOW_COUNT_SHIFT   0
#define BNC_USER_AXI_ERRORS_MASK      0xFFFF0000u
#define BNC_USER_AXI_ERRORS_SHIFT     16
#define BNC_USER_SLOT_DROP_COUNT_MASK  0x0000FFFFu
#define BNC_USER_SLOT_DROP_COUNT_SHIFT 0

/* job descriptor words */
#define BNC_DESC0_TAG_MASK          0x0000FFFFu
#define BNC_DESC0_TAG_SHIFT         0
#define BNC_DESC0_USER_MASK         0x000F0000u
#define BNC_DESC0_USER_SHIFT        16
#define BNC_DESC0_FRAME_ID_MASK     0x0FF00000u
#define BNC_DESC0_FRAME_ID_SHIFT    20
#define BNC_DESC1_MODULATION_MASK   0x00000003u
#define BNC_DESC1_MODULATION_SHIFT  0
#define BNC_DESC1_CODE_MASK         0x0000001Cu
#define BNC_DESC1_CODE_SHIFT        2
#define BNC_DESC1_RV_MASK           0x00000060u
#define BNC_DESC1_RV_SHIFT          5
#define BNC_DESC1_NEW_DATA_MASK     0x00000080u
#define BNC_DESC1_NEW_DATA_SHIFT    7
#define BNC_DESC1_LAYER_MASK_MASK   0x00000F00u
#define BNC_DESC1_LAYER_MASK_SHIFT  8
#define BNC_DESC1_LAST_RANGE_MASK   0x00003000u
#define BNC_DESC1_LAST_RANGE_SHIFT  12
#define BNC_DESC1_PASS_WEIGHT_MASK  0x000F0000u
#define BNC_DESC1_PASS_WEIGHT_SHIFT 16
#define BNC_DESC1_MAX_PASSES_MASK   0x00F00000u
#define BNC_DESC1_MAX_PASSES_SHIFT  20
#define BNC_DESC2_NUM_CW_MASK       0x000001FFu
#define BNC_DESC2_NUM_CW_SHIFT      0
#define BNC_DESC2_E_MASK            0xFFFF0000u
#define BNC_DESC2_E_SHIFT           16
#define BNC_DESC_RANGE_WORD(r)      (3u + (r))
#define BNC_DESC_RANGE_FIRST_MASK   0x000007FFu
#define BNC_DESC_RANGE_FIRST_SHIFT  0
#define BNC_DESC_RANGE_LAST_MASK    0x07FF0000u
#define BNC_DESC_RANGE_LAST_SHIFT   16
#define BNC_DESC_HARQ_IN_LO         7u
#define BNC_DESC_HARQ_IN_HI         8u
#define BNC_DESC_HARQ_OUT_LO        9u
#define BNC_DESC_HARQ_OUT_HI        10u
#define BNC_DESC_OUT_LO             11u
#define BNC_DESC_OUT_HI             12u
#define BNC_DESC_ADDR_HI_MASK       0x000000FFu
#define BNC_DESC_ADDR_HI_SHIFT      0

#define BNC_MOD_QPSK    0u
#define BNC_MOD_QAM16   1u
#define BNC_MOD_QAM64   2u
#define BNC_MOD_QAM256  3u

/* completion words */
#define BNC_COMPL0_TAG_MASK           0x0000FFFFu
#define BNC_COMPL0_TAG_SHIFT          0
#define BNC_COMPL0_USER_MASK          0x000F0000u
#define BNC_COMPL0_USER_SHIFT         16
#define BNC_COMPL0_STATUS_MASK        0x00F00000u
#define BNC_COMPL0_STATUS_SHIFT       20
#define BNC_COMPL0_FRAME_ID_MASK      0xFF000000u
#define BNC_COMPL0_FRAME_ID_SHIFT     24
#define BNC_COMPL1_NUM_CW_MASK        0x000001FFu
#define BNC_COMPL1_NUM_CW_SHIFT       0
#define BNC_COMPL1_CRC_PASS_MASK      0x01FF0000u
#define BNC_COMPL1_CRC_PASS_SHIFT     16
#define BNC_COMPL2_DECODE_FAIL_MASK   0x000001FFu
#define BNC_COMPL2_DECODE_FAIL_SHIFT  0
#define BNC_COMPL2_PASSES_MASK        0xFFFF0000u
#define BNC_COMPL2_PASSES_SHIFT       16
#define BNC_COMPL3_OVERFLOW_MASK      0x0000FFFFu
#define BNC_COMPL3_OVERFLOW_SHIFT     0
#define BNC_COMPL3_DROP_MASK          0xFFFF0000u
#define BNC_COMPL3_DROP_SHIFT         16
#define BNC_COMPL4_WINDOW_MASK        0x000000FFu
#define BNC_COMPL4_WINDOW_SHIFT       0
#define BNC_COMPL4_READ_ERROR_MASK    0x0000FF00u
#define BNC_COMPL4_READ_ERROR_SHIFT   8
#define BNC_COMPL4_WRITE_ERROR_MASK   0x00FF0000u
#define BNC_COMPL4_WRITE_ERROR_SHIFT  16
#define BNC_COMPL4_REASON_MASK        0x0F000000u
#define BNC_COMPL4_REASON_SHIFT       24
#define BNC_COMPL4_HARQ_VALID         (1u << 28)
#define BNC_COMPL4_DATA_VALID         (1u << 29)
#define BNC_COMPL4_INPUT_ERROR        (1u << 30)
#define BNC_COMPL5_FIRST_PASS_TIME    5u
#define BNC_COMPL6_DONE_TIME          6u
#define BNC_COMPL7_EXTRA_PASSES_MASK  0x0000FFFFu
#define BNC_COMPL7_EXTRA_PASSES_SHIFT 0
#define BNC_COMPL7_SLOT_DROP_COUNT_MASK  0x00FF0000u
#define BNC_COMPL7_SLOT_DROP_COUNT_SHIFT 16

/* completion status */
#define BNC_STATUS_OK           0u
#define BNC_STATUS_DECODE_FAIL  1u
#define BNC_STATUS_INVALID      2u
#define BNC_STATUS_LATE         3u
#define BNC_STATUS_INPUT_ERROR  4u
#define BNC_STATUS_QUOTA        5u
#define BNC_STATUS_WINDOW       6u
#define BNC_STATUS_AXI_ERROR    7u
#define BNC_STATUS_WATCHDOG     8u
#define BNC_STATUS_ABORT        9u

/* invalid reasons */
#define BNC_INVALID_NONE        0u
#define BNC_INVALID_USER        1u
#define BNC_INVALID_CODE        2u
#define BNC_INVALID_LAYERS      3u
#define BNC_INVALID_RANGES      4u
#define BNC_INVALID_OVERLAP     5u
#define BNC_INVALID_CAPACITY    6u
#define BNC_INVALID_LENGTH      7u
#define BNC_INVALID_WINDOW      8u
#define BNC_INVALID_HARQ        9u
#define BNC_INVALID_PASSES      10u
#define BNC_INVALID_BUDGET      11u
#define BNC_INVALID_DUPLICATE   12u
#define BNC_INVALID_COUNT       13u
#define BNC_INVALID_E_RANGE     14u
#define BNC_INVALID_GRID        15u

#endif
