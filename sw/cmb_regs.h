/* Chengde-MBIST register map, program element layout and JTAG REGACC layout */
#ifndef CMB_REGS_H
#define CMB_REGS_H

#include <stdint.h>

/* Register byte offsets */
#define CMB_ID                      0x000u
#define CMB_CTRL                    0x004u
#define CMB_STATUS                  0x008u
#define CMB_ERROR                   0x00Cu
#define CMB_MODE                    0x010u
#define CMB_BUDGET                  0x014u
#define CMB_PROG_SEL                0x018u
#define CMB_IRQ_EN                  0x01Cu
#define CMB_IRQ_STATUS              0x020u
#define CMB_CYCLES_LO               0x024u
#define CMB_CYCLES_HI               0x028u
#define CMB_SESSIONS                0x02Cu
#define CMB_GROUP_FAIL              0x030u
#define CMB_PERIOD                  0x034u
#define CMB_TIMER_RUNS              0x038u
#define CMB_TIMER_OVERRUNS          0x03Cu
#define CMB_MEM_EN(w)               (0x040u + 4u * (uint32_t)(w))
#define CMB_LOG_DATA(w)             (0x060u + 4u * (uint32_t)(w))
#define CMB_LOG_STATUS              0x06Cu
#define CMB_LOG_POP                 0x070u
#define CMB_GRANT_TIMEOUT           0x074u
#define CMB_GRANT_ERRS              0x078u
#define CMB_RESULT_SEL              0x080u
#define CMB_RESULT_STATUS           0x084u
#define CMB_RESULT_REPAIR_ROW(k)    (0x088u + 4u * (uint32_t)(k))
#define CMB_RESULT_REPAIR_COL       0x090u
#define CMB_RESULT_ECC(k)           (0x094u + 4u * (uint32_t)(k))
#define CMB_RESULT_COLFAIL(w)       (0x0A0u + 4u * (uint32_t)(w))
#define CMB_FUSE_PULSE              0x0C0u
#define CMB_FUSE_STATUS             0x0C4u
#define CMB_PROG_RAM(e, w)          (0x400u + 16u * (uint32_t)(e) + 4u * (uint32_t)(w))

#define CMB_MEM_EN_WORDS            8u
/* A ROM has no column-fail vector: RESULT_COLFAIL holds its signature, bits
   above its width read 0 */
#define CMB_RESULT_COLFAIL_WORDS    8u
#define CMB_PROG_RAM_ELEMS          32u
#define CMB_ELEM_WORDS              4u

#define CMB_ID_VALUE                0x434D0100u

/* Reset values */
#define CMB_MODE_RESET              0x00000300u
#define CMB_BUDGET_RESET            0x0000FFFFu
#define CMB_PROG_SEL_RESET          0x00000002u
#define CMB_FUSE_PULSE_RESET        0x00001000u
#define CMB_GRANT_TIMEOUT_RESET     0x00001000u

/* CTRL commands: write exactly one */
#define CMB_CTRL_START              (1u << 0)
#define CMB_CTRL_ABORT              (1u << 1)
#define CMB_CTRL_PAUSE              (1u << 2)
#define CMB_CTRL_RESUME             (1u << 3)
#define CMB_CTRL_CONTINUE           (1u << 4)
#define CMB_CTRL_BURN               (1u << 5)

/* STATUS */
#define CMB_STATUS_BUSY             (1u << 0)
#define CMB_STATUS_DONE             (1u << 1)
#define CMB_STATUS_PAUSED           (1u << 2)
#define CMB_STATUS_ABORTED          (1u << 3)
#define CMB_STATUS_PASS             (1u << 4)
#define CMB_STATUS_FAIL             (1u << 5)
#define CMB_STATUS_LOG_FULL         (1u << 6)
#define CMB_STATUS_REPAIR_READY     (1u << 7)
#define CMB_STATUS_FUSE_BUSY        (1u << 8)
#define CMB_STATUS_ERROR            (1u << 9)

/* ERROR, write one to clear */
#define CMB_ERROR_PROG_ERR          (1u << 0)
#define CMB_ERROR_BUDGET_ERR        (1u << 1)
#define CMB_ERROR_NOT_READY         (1u << 2)
#define CMB_ERROR_CMD_ERR           (1u << 3)
#define CMB_ERROR_BURN_ERR          (1u << 4)
#define CMB_ERROR_IMAGE_ERR         (1u << 5)
#define CMB_ERROR_MODE_ERR          (1u << 6)
#define CMB_ERROR_GRANT_ERR         (1u << 7)

/* MODE */
#define CMB_MODE_DIAG_SHIFT         0u
#define CMB_MODE_DIAG_MASK          (0x3u << CMB_MODE_DIAG_SHIFT)
#define CMB_MODE_REPAIR             (1u << 4)
#define CMB_MODE_TRANSPARENT        (1u << 5)
#define CMB_MODE_INFIELD            (1u << 6)
#define CMB_MODE_ECC_LOG            (1u << 7)
#define CMB_MODE_MAX_PASSES_SHIFT   8u
#define CMB_MODE_MAX_PASSES_MASK    (0xFu << CMB_MODE_MAX_PASSES_SHIFT)

#define CMB_DIAG_GONOGO             0u
#define CMB_DIAG_FIRST_FAIL         1u
#define CMB_DIAG_FULL_LOG           2u

/* BUDGET */
#define CMB_BUDGET_MASK             0xFFFFu

/* PROG_SEL */
#define CMB_PROG_SEL_MASK           0xFu
#define CMB_PROG_SEL_RAM            0u
#define CMB_PROG_SEL_MATS_PLUS      1u
#define CMB_PROG_SEL_MARCH_CM       2u
#define CMB_PROG_SEL_MARCH_LR       3u
#define CMB_PROG_SEL_LR_UCFDST      4u
#define CMB_PROG_SEL_CM_UCFST       5u
#define CMB_PROG_SEL_CM_RCFST       6u
#define CMB_PROG_SEL_CM_CRCFST      7u
#define CMB_PROG_SEL_CM_CCFST       8u
#define CMB_PROG_SEL_LR_CRCFDST     9u
#define CMB_PROG_SEL_ROM_SIG        10u
#define CMB_PROG_SEL_TWO_PORT       11u
#define CMB_PROG_SEL_TRANS_CM       12u
#define CMB_PROG_SEL_TRANS_LR       13u
#define CMB_PROG_SEL_TRANS_UCF      14u

/* PERIOD in units of CMB_PERIOD_UNIT cycles, 0 off; a write restarts the
   count. An expiry starts a run when BUSY, FUSE_BUSY, IRQ_STATUS.DONE,
   STATUS.ERROR and LOG_STATUS.COUNT are all clear, and counts in TIMER_RUNS;
   any other expiry counts in TIMER_OVERRUNS. */
#define CMB_PERIOD_MASK             0xFFFFu
#define CMB_PERIOD_UNIT             65536u
#define CMB_TIMER_COUNT_MASK        0xFFFFu

/* GRANT_TIMEOUT (0 acts as 1), GRANT_ERRS (cleared at START, saturating) */
#define CMB_GRANT_TIMEOUT_MASK      0xFFFFu
#define CMB_GRANT_ERRS_MASK         0xFFu

/* IRQ_EN and IRQ_STATUS (write one to clear) */
#define CMB_IRQ_DONE                (1u << 0)
#define CMB_IRQ_LOG_FULL            (1u << 1)
#define CMB_IRQ_ERROR               (1u << 2)

/* FUSE_PULSE, FUSE_STATUS */
#define CMB_FUSE_PULSE_MASK         0xFFFFu
#define CMB_FUSE_IMAGES_SHIFT       0u
#define CMB_FUSE_IMAGES_MASK        (0xFFu << CMB_FUSE_IMAGES_SHIFT)
#define CMB_FUSE_BAD_IMAGES_SHIFT   8u
#define CMB_FUSE_BAD_IMAGES_MASK    (0xFFu << CMB_FUSE_BAD_IMAGES_SHIFT)
#define CMB_FUSE_NEXT_WORD_SHIFT    16u
#define CMB_FUSE_NEXT_WORD_MASK     (0x1FFu << CMB_FUSE_NEXT_WORD_SHIFT)
#define CMB_FUSE_RESULT_SHIFT       25u
#define CMB_FUSE_RESULT_MASK        (0x7u << CMB_FUSE_RESULT_SHIFT)

#define CMB_BURN_NONE               0u
#define CMB_BURN_GOOD               1u
#define CMB_BURN_NOTHING            2u
#define CMB_BURN_NO_ROOM            3u
#define CMB_BURN_VERIFY             4u
#define CMB_BURN_NOT_FOUND          5u

/* eFuse image: marker word, header word (length, inverse length), check seed */
#define CMB_FUSE_WORDS              256u
#define CMB_FUSE_MARKER             0xC3A55A3Cu
#define CMB_FUSE_CHECK_SEED         0xFFFFFFFFu

/* CYCLES_HI, SESSIONS */
#define CMB_CYCLES_HI_MASK          0xFFu
#define CMB_SESSIONS_MASK           0x3FFu

/* Diagnosis record. LOG_DATA0 holds word 0 of the head record and its read
   takes the master's snapshot; LOG_DATA1 and LOG_DATA2 hold words 1 and 2 of
   that snapshot. */
#define CMB_LOG_WORDS               3u
#define CMB_LOG0_SESSION_SHIFT      0u
#define CMB_LOG0_SESSION_MASK       (0x3FFu << CMB_LOG0_SESSION_SHIFT)
#define CMB_LOG0_MEM_SHIFT          10u
#define CMB_LOG0_MEM_MASK           (0xFFu << CMB_LOG0_MEM_SHIFT)
#define CMB_LOG0_ADDR_SHIFT         18u
#define CMB_LOG0_ADDR_MASK          (0x1FFFu << CMB_LOG0_ADDR_SHIFT)
#define CMB_LOG0_VALID              (1u << 31)
#define CMB_LOG1_ELEM_SHIFT         0u
#define CMB_LOG1_ELEM_MASK          (0x3Fu << CMB_LOG1_ELEM_SHIFT)
#define CMB_LOG1_ITER_SHIFT         6u
#define CMB_LOG1_ITER_MASK          (0x3FFu << CMB_LOG1_ITER_SHIFT)
#define CMB_LOG1_OP_SHIFT           16u
#define CMB_LOG1_OP_MASK            (0x7u << CMB_LOG1_OP_SHIFT)
#define CMB_LOG1_PAIRED             (1u << 19)
#define CMB_LOG2_LOW_BIT_SHIFT      0u
#define CMB_LOG2_LOW_BIT_MASK       (0xFFu << CMB_LOG2_LOW_BIT_SHIFT)
#define CMB_LOG2_HIGH_BIT_SHIFT     8u
#define CMB_LOG2_HIGH_BIT_MASK      (0xFFu << CMB_LOG2_HIGH_BIT_SHIFT)
#define CMB_LOG2_COUNT_SHIFT        16u
#define CMB_LOG2_COUNT_MASK         (0xFu << CMB_LOG2_COUNT_SHIFT)

/* ECC record: with MODE.ECC_LOG set, word 2 bits 19:0 of a read record of a
   type with a code hold, for codeword w (0 or 1), its syndrome in bits
   10w+7:10w and its class in bits 10w+9:10w+8, in place of LOW_BIT, HIGH_BIT
   and COUNT. Syndrome bits at and above the code's check-bit count read 0, as
   does all of codeword 1 on a type with one codeword. Class 3 is miscorrected
   when the syndrome is nonzero and undetected when it is 0. */
#define CMB_ECC_WORDS_MAX           2u
#define CMB_LOG2_ECC_SYND_SHIFT(w)  (10u * (uint32_t)(w))
#define CMB_LOG2_ECC_SYND_MASK(w)   (0xFFu << CMB_LOG2_ECC_SYND_SHIFT(w))
#define CMB_LOG2_ECC_CLASS_SHIFT(w) (10u * (uint32_t)(w) + 8u)
#define CMB_LOG2_ECC_CLASS_MASK(w)  (0x3u << CMB_LOG2_ECC_CLASS_SHIFT(w))

#define CMB_ECC_CLEAN               0u
#define CMB_ECC_CE                  1u
#define CMB_ECC_DUE                 2u
#define CMB_ECC_SILENT              3u

static inline uint32_t cmb_log_ecc_syndrome(uint32_t word2, unsigned w)
{
    return (word2 & CMB_LOG2_ECC_SYND_MASK(w)) >> CMB_LOG2_ECC_SYND_SHIFT(w);
}

static inline uint32_t cmb_log_ecc_class(uint32_t word2, unsigned w)
{
    return (word2 & CMB_LOG2_ECC_CLASS_MASK(w)) >> CMB_LOG2_ECC_CLASS_SHIFT(w);
}

/* ROM signature record: a ROM's failing verdict, marked by an element index
   that no program reaches. Its address and syndrome fields hold the low 32
   bits of the signature difference D (signature XOR golden), D[12:0] in word 0
   bits 30:18 and D[31:13] in word 2 bits 18:0. */
#define CMB_LOG_SIG_ELEM            63u
#define CMB_LOG0_SIG_SHIFT          18u
#define CMB_LOG0_SIG_MASK           (0x1FFFu << CMB_LOG0_SIG_SHIFT)
#define CMB_LOG2_SIG_SHIFT          0u
#define CMB_LOG2_SIG_MASK           (0x7FFFFu << CMB_LOG2_SIG_SHIFT)

static inline int cmb_log_is_signature(uint32_t word1)
{
    return ((word1 & CMB_LOG1_ELEM_MASK) >> CMB_LOG1_ELEM_SHIFT) == CMB_LOG_SIG_ELEM;
}

static inline uint32_t cmb_log_signature_diff(uint32_t word0, uint32_t word2)
{
    return ((word0 & CMB_LOG0_SIG_MASK) >> CMB_LOG0_SIG_SHIFT) |
           (((word2 & CMB_LOG2_SIG_MASK) >> CMB_LOG2_SIG_SHIFT) << 13);
}

/* LOG_STATUS, LOG_POP. A pop is refused with a bus error unless the snapshot
   of the master's last LOG_DATA0 read is still live; the host then drops the
   words it read and reads LOG_DATA0 again. */
#define CMB_LOG_STATUS_COUNT_MASK   0x3Fu
#define CMB_LOG_STATUS_DRAINED      (1u << 8)
#define CMB_LOG_STATUS_LOG_FULL     (1u << 9)
#define CMB_LOG_STATUS_RESET        0x00000100u
#define CMB_LOG_POP_ONE             (1u << 0)
#define CMB_LOG_DEPTH               32u

/* RESULT_SEL, RESULT_STATUS */
#define CMB_RESULT_SEL_MASK         0xFFu
#define CMB_RESULT_TESTED           (1u << 0)
#define CMB_RESULT_FAIL             (1u << 1)
#define CMB_RESULT_REPAIRED         (1u << 2)
#define CMB_RESULT_UNREPAIRABLE     (1u << 3)
#define CMB_RESULT_PASSES_SHIFT     4u
#define CMB_RESULT_PASSES_MASK      (0xFu << CMB_RESULT_PASSES_SHIFT)
#define CMB_RESULT_GRANT_TIMEOUT    (1u << 8)
#define CMB_RESULT_GRANT_LOST       (1u << 9)

/* RESULT_REPAIR_ROW and RESULT_REPAIR_COL: two spares per word, at bits 0 and 16 */
#define CMB_SPARE_SHIFT(n)          (16u * ((uint32_t)(n) & 1u))
#define CMB_SPARE_ROW_MASK          0x3FFu
#define CMB_SPARE_ROW_ENABLE        (1u << 10)
#define CMB_SPARE_ROW_RETIRED       (1u << 11)
#define CMB_SPARE_COL_MASK          0xFFu
#define CMB_SPARE_COL_ENABLE        (1u << 8)
#define CMB_SPARE_COL_RETIRED       (1u << 9)
#define CMB_RESULT_SESSION_SHIFT    16u
#define CMB_RESULT_SESSION_MASK     (0x3FFu << CMB_RESULT_SESSION_SHIFT)

/* RESULT_ECC[0] holds CE and DUE, RESULT_ECC[1] MISCORRECTED and UNDETECTED.
   Each count stops at 65,535 and reads 0 on a type without a code. */
#define CMB_RESULT_ECC_WORDS        2u
#define CMB_RESULT_ECC_CE_SHIFT     0u
#define CMB_RESULT_ECC_CE_MASK      (0xFFFFu << CMB_RESULT_ECC_CE_SHIFT)
#define CMB_RESULT_ECC_DUE_SHIFT    16u
#define CMB_RESULT_ECC_DUE_MASK     (0xFFFFu << CMB_RESULT_ECC_DUE_SHIFT)
#define CMB_RESULT_ECC_MIS_SHIFT    0u
#define CMB_RESULT_ECC_MIS_MASK     (0xFFFFu << CMB_RESULT_ECC_MIS_SHIFT)
#define CMB_RESULT_ECC_UND_SHIFT    16u
#define CMB_RESULT_ECC_UND_MASK     (0xFFFFu << CMB_RESULT_ECC_UND_SHIFT)

/*
 * Program element, 128 bits as four words. The word (0 to 3) and the bit
 * position within it follow each field's name.
 */
#define CMB_ELEM_KIND_WORD          0u
#define CMB_ELEM_KIND_SHIFT         0u
#define CMB_ELEM_KIND_MASK          (0x3u << CMB_ELEM_KIND_SHIFT)
#define CMB_ELEM_ORDER_SHIFT        2u
#define CMB_ELEM_ORDER_MASK         (0x3u << CMB_ELEM_ORDER_SHIFT)
#define CMB_ELEM_WALK_SHIFT         4u
#define CMB_ELEM_WALK_MASK          (0x1u << CMB_ELEM_WALK_SHIFT)
#define CMB_ELEM_COMPLEMENT_SHIFT   5u
#define CMB_ELEM_COMPLEMENT_MASK    (0x1u << CMB_ELEM_COMPLEMENT_SHIFT)
#define CMB_ELEM_OP_COUNT_SHIFT     6u
#define CMB_ELEM_OP_COUNT_MASK      (0xFu << CMB_ELEM_OP_COUNT_SHIFT)
#define CMB_ELEM_BG_SET_SHIFT       10u
#define CMB_ELEM_BG_SET_MASK        (0xFu << CMB_ELEM_BG_SET_SHIFT)
#define CMB_ELEM_BG_MODE_SHIFT      14u
#define CMB_ELEM_BG_MODE_MASK       (0x3u << CMB_ELEM_BG_MODE_SHIFT)
#define CMB_ELEM_BG_INDEX_SHIFT     16u
#define CMB_ELEM_BG_INDEX_MASK      (0x3FFu << CMB_ELEM_BG_INDEX_SHIFT)
#define CMB_ELEM_INTRA_SHIFT        26u
#define CMB_ELEM_INTRA_MASK         (0x3u << CMB_ELEM_INTRA_SHIFT)
#define CMB_ELEM_LOOP_BEGIN         (1u << 28)
#define CMB_ELEM_LOOP_END           (1u << 29)
#define CMB_ELEM_LOOP_MODE_SHIFT    30u
#define CMB_ELEM_LOOP_MODE_MASK     (0x3u << CMB_ELEM_LOOP_MODE_SHIFT)

/* Word 1 */
#define CMB_ELEM_LOOP_COUNT_SHIFT   0u
#define CMB_ELEM_LOOP_COUNT_MASK    (0xFFu << CMB_ELEM_LOOP_COUNT_SHIFT)
#define CMB_ELEM_HAMMER_SHIFT       8u
#define CMB_ELEM_HAMMER_MASK        (0xFFu << CMB_ELEM_HAMMER_SHIFT)
#define CMB_ELEM_MASK_PAT_SHIFT     16u
#define CMB_ELEM_MASK_PAT_MASK      (0xFu << CMB_ELEM_MASK_PAT_SHIFT)
#define CMB_ELEM_DELAY_SHIFT_SHIFT  20u
#define CMB_ELEM_DELAY_SHIFT_MASK   (0xFu << CMB_ELEM_DELAY_SHIFT_SHIFT)
#define CMB_ELEM_INTRA_INVERT       (1u << 24)
/* Signature element (element bit 57): reads only, and only ROM types take part */
#define CMB_ELEM_SIGNATURE          (1u << 25)
/* Paired reads (element bits 60:58 and 62:61): relation and data source */
#define CMB_ELEM_PAIR_SHIFT         26u
#define CMB_ELEM_PAIR_MASK          (0x7u << CMB_ELEM_PAIR_SHIFT)
#define CMB_ELEM_PAIR_SRC_SHIFT     29u
#define CMB_ELEM_PAIR_SRC_MASK      (0x3u << CMB_ELEM_PAIR_SRC_SHIFT)

/* Words 2 and 3: op k at element bit 64 + 5k, delay count at bits 127:104 */
#define CMB_ELEM_OP_BIT(k)          (64u + 5u * (uint32_t)(k))
#define CMB_ELEM_OP_BITS            5u
#define CMB_ELEM_DELAY_COUNT_SHIFT  8u
#define CMB_ELEM_DELAY_COUNT_MASK   (0xFFFFFFu << CMB_ELEM_DELAY_COUNT_SHIFT)

/* Field values */
#define CMB_KIND_MARCH              0u
#define CMB_KIND_DELAY              1u
#define CMB_KIND_END                2u

#define CMB_ORDER_UP                0u
#define CMB_ORDER_DOWN              1u
#define CMB_ORDER_EITHER            2u

#define CMB_PAIR_OFF                0u
#define CMB_PAIR_COL_NEXT           1u
#define CMB_PAIR_COL_PREV           2u
#define CMB_PAIR_ROW_NEXT           3u
#define CMB_PAIR_ROW_PREV           4u

#define CMB_WALK_FAST_COL           0u
#define CMB_WALK_FAST_ROW           1u

#define CMB_BG_SOLID                0u
#define CMB_BG_CHECKER              1u
#define CMB_BG_ROW_STRIPE           2u
#define CMB_BG_COL_STRIPE           3u
#define CMB_BG_UCFST                4u
#define CMB_BG_RCFST                5u
#define CMB_BG_CRCFST               6u
#define CMB_BG_CCFST                7u
#define CMB_BG_UCFDST               8u
#define CMB_BG_CRCFDST              9u

#define CMB_BG_MODE_FIXED           0u
#define CMB_BG_MODE_LOOP            1u
#define CMB_BG_MODE_LAST            2u

#define CMB_INTRA_ALL               0u
#define CMB_INTRA_NO_SUBARRAY       1u
#define CMB_INTRA_ADJACENT_ONLY     2u

#define CMB_LOOP_FIXED              0u
#define CMB_LOOP_LOG2B              1u
#define CMB_LOOP_B                  2u

/* One op, 5 bits */
#define CMB_OP_WRITE                (1u << 0)
#define CMB_OP_SRC_SHIFT            1u
#define CMB_OP_SRC_MASK             (0x3u << CMB_OP_SRC_SHIFT)
#define CMB_OP_HAMMER               (1u << 3)
#define CMB_OP_BYTE_MASK            (1u << 4)

#define CMB_SRC_D                   0u
#define CMB_SRC_NOT_D               1u
#define CMB_SRC_P                   2u
#define CMB_SRC_NOT_P               3u

/* JTAG */
#define CMB_JTAG_IDCODE             0x1C3B0001u
#define CMB_JTAG_IR_BITS            4u
#define CMB_JTAG_IR_IDCODE          0x1u
#define CMB_JTAG_IR_REGACC          0x8u
#define CMB_JTAG_IR_BYPASS          0xFu

/* REGACC data register, 50 bits, shifted least significant bit first */
#define CMB_REGACC_BITS             50u
#define CMB_REGACC_DATA_SHIFT       0u
#define CMB_REGACC_DATA_MASK        0xFFFFFFFFull
#define CMB_REGACC_ADDR_SHIFT       32u
#define CMB_REGACC_ADDR_MASK        (0xFFFull << CMB_REGACC_ADDR_SHIFT)
#define CMB_REGACC_CMD_SHIFT        48u
#define CMB_REGACC_CMD_MASK         (0x3ull << CMB_REGACC_CMD_SHIFT)

#define CMB_REGACC_CMD_NONE         0u
#define CMB_REGACC_CMD_READ         1u
#define CMB_REGACC_CMD_WRITE        2u

#define CMB_REGACC_STATUS_OK        0u
#define CMB_REGACC_STATUS_ERR       1u
#define CMB_REGACC_STATUS_PENDING   2u
#define CMB_REGACC_STATUS_NOT_DONE  3u

#endif /* CMB_REGS_H */
