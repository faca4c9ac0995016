/* Corsham-MBIST register map, release 1.0 */
#ifndef CMB_REGS_H
#define CMB_REGS_H

/* Field helpers */
#define CMB_FIELD_GET(value, field) \
  (((value) & field##_MASK) >> field##_SHIFT)

/* Adding the zeroed mask widens value to the mask's type before the shift,
   so fields above bit 31 of the 64-bit collar registers shift safely. */
#define CMB_FIELD_PUT(field, value) \
  ((((value) + (field##_MASK & 0u)) << field##_SHIFT) & field##_MASK)

/* Sizes */
#define CMB_GROUPS              4u
#define CMB_COLLARS_PER_GROUP   16u
#define CMB_COLLARS_MAX         18u
#define CMB_GROUP_COLLARS(g)    ((g) == 2u ? 18u : 16u)
#define CMB_COLLAR_BITS         5u
#define CMB_INSTANCES           66u
#define CMB_TCAMS               2u
#define CMB_FLASH_BANKS         2u
#define CMB_WEIGHTS             68u
#define CMB_CONTROLLERS         5u
#define CMB_REPAIRABLE          24u
#define CMB_ELEMENTS_MAX        32u
#define CMB_OPS_MAX             8u
#define CMB_USER_WORDS          5u
#define CMB_PAUSE_REGS          3u
#define CMB_SYN_ENTRIES         8u
#define CMB_SYN_READS_MAX       64u
#define CMB_DLOG_RECORD_WORDS   8u
#define CMB_DLOG_DEPTH(g)       ((g) < 2u ? 18u : ((g) == 2u ? 17u : 20u))
#define CMB_GROUP_WIDTH(g)      ((g) < 2u ? 144u : ((g) == 2u ? 72u : 128u))
#define CMB_FL_STEPS            16u
#define CMB_FL_LOG_ENTRIES      4u
#define CMB_FL_LOG_WORDS        8u

/* Windows */
#define CMB_WINDOW_SIZE         0x1000u
#define CMB_GLOBAL_BASE         0x0000u
#define CMB_SEQ_BASE(g)         (0x1000u * ((g) + 1u))
#define CMB_FLASH_BASE          0x5000u
#define CMB_REPAIR_BASE         0x6000u

#define CMB_GLOBAL_ADDR(offset) (CMB_GLOBAL_BASE + (offset))
#define CMB_SEQ_ADDR(g, offset) (CMB_SEQ_BASE(g) + (offset))
#define CMB_FLASH_ADDR(offset)  (CMB_FLASH_BASE + (offset))
#define CMB_REPAIR_ADDR(offset) (CMB_REPAIR_BASE + (offset))

/* Memory types */
#define CMB_TYPE_A              0u
#define CMB_TYPE_B              1u
#define CMB_TYPE_C              2u
#define CMB_TYPE_D              3u
#define CMB_TYPE_E              4u
#define CMB_TYPE_F              5u
#define CMB_TYPE_G              6u
#define CMB_TYPE_H              7u
#define CMB_TYPES               8u

/* Instance and controller numbering. The SRAMs are instances 0 to 63, the
   flash banks 64 and 65, and the TCAMs (group 2, collars 16 and 17) 66 and 67. */
#define CMB_INSTANCE(g, c)      ((c) < 16u ? 16u * (g) + (c) : 50u + (c))
#define CMB_FLASH_INSTANCE(b)   (64u + (b))
#define CMB_TCAM_INSTANCE(t)    (66u + (t))
#define CMB_REPAIR_INDEX(g, c)  (8u * (g) + (c))
#define CMB_CTRL_SEQ(g)         (g)
#define CMB_CTRL_FLASH          4u

/*
 * Global window
 */

#define CMB_ID                  0x000u
#define CMB_SCHED_CTRL          0x004u
#define CMB_SCHED_STATUS        0x008u
#define CMB_BUDGET              0x00Cu
#define CMB_IRQ_STATUS          0x010u
#define CMB_IRQ_ENABLE          0x014u
#define CMB_DEMAND(n)           (0x020u + 4u * (n))
#define CMB_WEIGHT(w)           (0x100u + 4u * (w))
#define CMB_WEIGHT_WORDS        17u

/* ID */
#define CMB_ID_VALUE            0xC3B10102u
#define CMB_ID_PART_SHIFT       16
#define CMB_ID_PART_MASK        0xFFFF0000u
#define CMB_ID_VERSION_SHIFT    0
#define CMB_ID_VERSION_MASK     0x0000FFFFu

/* SCHED_CTRL */
#define CMB_SCHED_CTRL_START            (1u << 0)
#define CMB_SCHED_CTRL_ABORT            (1u << 1)
#define CMB_SCHED_CTRL_PARALLEL         (1u << 2)
#define CMB_SCHED_CTRL_REQUEST_SHIFT    8
#define CMB_SCHED_CTRL_REQUEST_MASK     0x00001F00u
#define CMB_SCHED_CTRL_RESET            0x00001F00u

/* SCHED_STATUS, also the TAP STATUS word */
#define CMB_SCHED_STATUS_BUSY               (1u << 0)
#define CMB_SCHED_STATUS_DONE               (1u << 1)
#define CMB_SCHED_STATUS_FAIL               (1u << 2)
#define CMB_SCHED_STATUS_ERROR              (1u << 3)
#define CMB_SCHED_STATUS_REPAIR_BUSY        (1u << 4)
#define CMB_SCHED_STATUS_REPAIR_LOAD        (1u << 5)
#define CMB_SCHED_STATUS_CTRL_DONE_SHIFT    8
#define CMB_SCHED_STATUS_CTRL_DONE_MASK     0x00001F00u
#define CMB_SCHED_STATUS_CTRL_FAIL_SHIFT    16
#define CMB_SCHED_STATUS_CTRL_FAIL_MASK     0x001F0000u
#define CMB_SCHED_STATUS_CTRL_ERROR_SHIFT   24
#define CMB_SCHED_STATUS_CTRL_ERROR_MASK    0x1F000000u

/* BUDGET, DEMAND */
#define CMB_BUDGET_SHIFT        0
#define CMB_BUDGET_MASK         0x0000FFFFu
#define CMB_BUDGET_RESET        0x0000FFFFu
#define CMB_DEMAND_SHIFT        0
#define CMB_DEMAND_MASK         0x0000FFFFu

/* IRQ_STATUS, IRQ_ENABLE */
#define CMB_IRQ_DONE            (1u << 0)

/* WEIGHT: byte k of word w is instance 4w + k, so WEIGHT16 holds the flash
   banks in its low bytes and the TCAMs in its upper bytes */
#define CMB_WEIGHT_RESET        0x01010101u
#define CMB_WEIGHT_OF(inst)     CMB_WEIGHT((inst) >> 2)
#define CMB_WEIGHT_SHIFT(inst)  (8u * ((inst) & 3u))
#define CMB_WEIGHT_MASK(inst)   (0xFFu << CMB_WEIGHT_SHIFT(inst))

/*
 * Sequencer window, offsets from CMB_SEQ_BASE(g)
 */

#define CMB_SEQ_STATUS          0x000u
#define CMB_RUN_CFG             0x004u
#define CMB_COLLAR_EN           0x008u
#define CMB_PROG_LENGTH         0x00Cu
#define CMB_DONE_MAP            0x010u
#define CMB_FAIL_MAP            0x014u
#define CMB_INVALID_MAP         0x018u
#define CMB_CYCLE_LO            0x020u
#define CMB_CYCLE_HI            0x024u
#define CMB_PROG_SUMMARY        0x028u
#define CMB_PAUSE(n)            (0x040u + 4u * (n))
#define CMB_PAUSE0              0x040u
#define CMB_PAUSE1              0x044u
#define CMB_PAUSE2              0x048u
#define CMB_RING_CTRL           0x080u
#define CMB_RING_DATA_LO        0x084u
#define CMB_RING_DATA_HI        0x088u
#define CMB_USER_BG_A(k)        (0x100u + 4u * (k))
#define CMB_USER_BG_B(k)        (0x120u + 4u * (k))
#define CMB_USER_MASK(k)        (0x140u + 4u * (k))
#define CMB_ELEM_CFG(e)         (0x400u + 8u * (e))
#define CMB_ELEM_OPS(e)         (0x404u + 8u * (e))

/* Datalog and resume, 0x800 to 0x9FF */
#define CMB_DLOG_HEAD(k)        (0x800u + 4u * (k))
#define CMB_DLOG_POP            0x820u
#define CMB_DLOG_STATUS         0x824u
#define CMB_DLOG_PUSHED         0x828u
#define CMB_DLOG_DROPPED        0x82Cu
#define CMB_DLOG_STALLS         0x830u
#define CMB_DLOG_DROP_MASK      0x834u
#define CMB_RESUME_CFG          0x840u
#define CMB_RESUME_CYCLE_LO     0x844u
#define CMB_RESUME_CYCLE_HI     0x848u

/* Syndromes, 0xA00 to 0xAFF */
#define CMB_SYN_LOW(e)          (0xA00u + 16u * (e))
#define CMB_SYN_HIGH(e)         (0xA04u + 16u * (e))
#define CMB_SYN_KEY(e)          (0xA08u + 16u * (e))
#define CMB_SYN_STATUS          0xA80u
#define CMB_SYN_OVERFLOW        0xA84u
#define CMB_SYN_OUTSIDE         0xA88u
#define CMB_SYN_RANGE           0xA8Cu

/* SEQ_STATUS */
#define CMB_SEQ_STATUS_BUSY             (1u << 0)
#define CMB_SEQ_STATUS_DONE             (1u << 1)
#define CMB_SEQ_STATUS_FAIL             (1u << 2)
#define CMB_SEQ_STATUS_ABORTED          (1u << 3)
#define CMB_SEQ_STATUS_INVALID          (1u << 4)
#define CMB_SEQ_STATUS_TRUNCATED        (1u << 5)
#define CMB_SEQ_STATUS_LOG_OVERFLOW     (1u << 6)
#define CMB_SEQ_STATUS_SYN_OVERFLOW     (1u << 7)
#define CMB_SEQ_STATUS_STALLED          (1u << 8)
#define CMB_SEQ_STATUS_CORRECTED        (1u << 9)
#define CMB_SEQ_STATUS_COLLAR_SHIFT     16
#define CMB_SEQ_STATUS_COLLAR_MASK      0x000F0000u
#define CMB_SEQ_STATUS_TYPE_SHIFT       20
#define CMB_SEQ_STATUS_TYPE_MASK        0x00700000u
#define CMB_SEQ_STATUS_COLLAR_HIGH      (1u << 23)

/* RUN_CFG */
#define CMB_RUN_CFG_PROGRAM_SHIFT       0
#define CMB_RUN_CFG_PROGRAM_MASK        0x00000003u
#define CMB_RUN_CFG_SEQUENTIAL          (1u << 2)
#define CMB_RUN_CFG_DROP                (1u << 3)
#define CMB_RUN_CFG_BITMAP              (1u << 4)
#define CMB_RUN_CFG_RESUME              (1u << 5)
#define CMB_RUN_CFG_APPLY_AT_END        (1u << 6)
#define CMB_RUN_CFG_ANALYSER_ENABLE     (1u << 7)
#define CMB_RUN_CFG_TRANSPARENT         (1u << 8)
#define CMB_RUN_CFG_ECC                 (1u << 9)

#define CMB_PROGRAM_MARCH_C_MINUS       0u
#define CMB_PROGRAM_DIAGNOSIS           1u
#define CMB_PROGRAM_USER                2u
#define CMB_PROGRAM_TCAM                3u

/* COLLAR_EN, DONE_MAP, FAIL_MAP, INVALID_MAP, DLOG_DROP_MASK. Group 2 has
   18 collars, the others 16. */
#define CMB_COLLAR_MAP_MASK             0x0000FFFFu
#define CMB_COLLAR_EN_RESET             0x0000FFFFu
#define CMB_GROUP_MAP_MASK(g)           ((g) == 2u ? 0x0003FFFFu : 0x0000FFFFu)
#define CMB_GROUP_COLLAR_EN_RESET(g)    CMB_GROUP_MAP_MASK(g)

/* PROG_LENGTH */
#define CMB_PROG_LENGTH_SHIFT           0
#define CMB_PROG_LENGTH_MASK            0x0000003Fu

/* CYCLE_HI, RESUME_CYCLE_HI */
#define CMB_CYCLE_HI_MASK               0x00000003u

/* PROG_SUMMARY */
#define CMB_PROG_SUMMARY_COLUMN_FAST    (1u << 0)
#define CMB_PROG_SUMMARY_BANK_FAST      (1u << 1)
#define CMB_PROG_SUMMARY_MASKED         (1u << 2)
#define CMB_PROG_SUMMARY_DIAGNOSIS      (1u << 3)
#define CMB_PROG_SUMMARY_STRIDE_SHIFT   4
#define CMB_PROG_SUMMARY_STRIDE_MASK    0x000000F0u
#define CMB_PROG_SUMMARY_READS_SHIFT    8
#define CMB_PROG_SUMMARY_READS_MASK     0x0000FF00u
#define CMB_PROG_SUMMARY_TRANSPARENT_OK (1u << 16)
#define CMB_PROG_SUMMARY_SEARCH         (1u << 17)
#define CMB_PROG_SUMMARY_SEARCH_MASKED  (1u << 18)
#define CMB_PROG_SUMMARY_SEARCH_OK      (1u << 19)
#define CMB_PROG_SUMMARY_RESET          0x00010500u

/* PAUSE0 to PAUSE2 */
#define CMB_PAUSE_MASK                  0x00FFFFFFu

/* RING_CTRL */
#define CMB_RING_CTRL_COLLAR_SHIFT      0
#define CMB_RING_CTRL_COLLAR_MASK       0x0000000Fu
#define CMB_RING_CTRL_REGISTER_SHIFT    4
#define CMB_RING_CTRL_REGISTER_MASK     0x00000070u
#define CMB_RING_CTRL_COLLAR_HIGH       (1u << 7)
#define CMB_RING_CTRL_WRITE             (1u << 8)
#define CMB_RING_CTRL_START             (1u << 9)
#define CMB_RING_CTRL_BUSY              (1u << 16)
#define CMB_RING_CTRL_ERROR             (1u << 17)

/* Collar index c (0 to 17) in the collar and collar_high fields */
#define CMB_RING_CTRL_COLLAR(c) \
  (((c) & 0xFu) | (((c) & 0x10u) ? CMB_RING_CTRL_COLLAR_HIGH : 0u))

/* Ring register codes and lengths */
#define CMB_RING_REG_SELECT             0u
#define CMB_RING_REG_STATUS             1u
#define CMB_RING_REG_EXEC_STATUS        2u
#define CMB_RING_REG_DIAGNOSIS          3u
#define CMB_RING_REG_SIGNATURE          4u
#define CMB_RING_REG_RESOURCE           5u
#define CMB_RING_REG_PREDICTION         6u
#define CMB_RING_REG_ECC                7u

#define CMB_RING_LEN_STATUS             16u
#define CMB_RING_LEN_EXEC_STATUS        64u
#define CMB_RING_LEN_DIAGNOSIS          64u
#define CMB_RING_LEN_SIGNATURE          32u
#define CMB_RING_LEN_RESOURCE           64u
#define CMB_RING_LEN_PREDICTION         32u
#define CMB_RING_LEN_ECC                64u

/* DLOG_STATUS */
#define CMB_DLOG_STATUS_COUNT_SHIFT     0
#define CMB_DLOG_STATUS_COUNT_MASK      0x0000001Fu
#define CMB_DLOG_STATUS_EMPTY           (1u << 8)
#define CMB_DLOG_STATUS_FULL            (1u << 9)
#define CMB_DLOG_STATUS_OVERFLOW        (1u << 10)
#define CMB_DLOG_STATUS_BITMAP          (1u << 11)
#define CMB_DLOG_STATUS_REPAIR_CHANGED  (1u << 12)

/* RESUME_CFG */
#define CMB_RESUME_CFG_COLLAR_SHIFT     0
#define CMB_RESUME_CFG_COLLAR_MASK      0x0000001Fu
#define CMB_RESUME_CFG_SUPPRESS         (1u << 8)

/* Datalog record, word 1 */
#define CMB_DLOG_COLLAR_SHIFT           0
#define CMB_DLOG_COLLAR_MASK            0x0000000Fu
#define CMB_DLOG_ELEMENT_SHIFT          4
#define CMB_DLOG_ELEMENT_MASK           0x000001F0u
#define CMB_DLOG_OPERATION_SHIFT        9
#define CMB_DLOG_OPERATION_MASK         0x00000E00u
#define CMB_DLOG_REPEAT_SHIFT           12
#define CMB_DLOG_REPEAT_MASK            0x0000F000u
#define CMB_DLOG_ADDRESS_SHIFT          16
#define CMB_DLOG_ADDRESS_MASK           0xFFFF0000u

/* Datalog record, word 2, with failing bits from word 3 on */
#define CMB_DLOG_CYCLE_HIGH_SHIFT       0
#define CMB_DLOG_CYCLE_HIGH_MASK        0x00000003u
#define CMB_DLOG_BITMAP                 (1u << 2)
#define CMB_DLOG_COLLAR_HIGH            (1u << 3)
#define CMB_DLOG_FAIL_BITS_WORD         3u

/* Failing bits of a search, the outcome word XOR the expected one */
#define CMB_SEARCH_HIT                  (1u << 0)
#define CMB_SEARCH_MULTI_HIT            (1u << 1)
#define CMB_SEARCH_INDEX_SHIFT          2
#define CMB_SEARCH_INDEX_MASK           0x000003FCu

/* Bitmap coordinate in the record's address field */
#define CMB_BITMAP_COLUMN_SHIFT         0
#define CMB_BITMAP_COLUMN_MASK          0x0007u
#define CMB_BITMAP_ROW_SHIFT            3
#define CMB_BITMAP_ROW_MASK             0x1FF8u
#define CMB_BITMAP_BANK_SHIFT           13
#define CMB_BITMAP_BANK_MASK            0x6000u

/* SYN_KEY */
#define CMB_SYN_KEY_ADDRESS_SHIFT       0
#define CMB_SYN_KEY_ADDRESS_MASK        0x0000FFFFu
#define CMB_SYN_KEY_COLLAR_SHIFT        16
#define CMB_SYN_KEY_COLLAR_MASK         0x001F0000u
#define CMB_SYN_KEY_VALID               (1u << 31)

/* SYN_STATUS */
#define CMB_SYN_STATUS_VALID_SHIFT      0
#define CMB_SYN_STATUS_VALID_MASK       0x0000000Fu
#define CMB_SYN_STATUS_OVERFLOW         (1u << 8)
#define CMB_SYN_STATUS_TRUNCATED        (1u << 9)
#define CMB_SYN_STATUS_LATE_FAIL        (1u << 10)

/* SYN_RANGE */
#define CMB_SYN_RANGE_LOW_SHIFT         0
#define CMB_SYN_RANGE_LOW_MASK          0x0000FFFFu
#define CMB_SYN_RANGE_HIGH_SHIFT        16
#define CMB_SYN_RANGE_HIGH_MASK         0xFFFF0000u
#define CMB_SYN_RANGE_RESET             0xFFFF0000u

/*
 * Microcode
 */

/* ELEM_CFG */
#define CMB_ELEM_CFG_OP_COUNT_SHIFT     0
#define CMB_ELEM_CFG_OP_COUNT_MASK      0x0000000Fu
#define CMB_ELEM_CFG_DOWN               (1u << 4)
#define CMB_ELEM_CFG_ORDER_SHIFT        5
#define CMB_ELEM_CFG_ORDER_MASK         0x00000060u
#define CMB_ELEM_CFG_MODE_SHIFT         7
#define CMB_ELEM_CFG_MODE_MASK          0x00000180u
#define CMB_ELEM_CFG_STRIDE_SHIFT       9
#define CMB_ELEM_CFG_STRIDE_MASK        0x00001E00u
#define CMB_ELEM_CFG_BACKGROUND_SHIFT   13
#define CMB_ELEM_CFG_BACKGROUND_MASK    0x0000E000u
#define CMB_ELEM_CFG_POLARITY           (1u << 16)
#define CMB_ELEM_CFG_PAUSE_SHIFT        17
#define CMB_ELEM_CFG_PAUSE_MASK         0x00060000u
#define CMB_ELEM_CFG_REPEAT_SHIFT       19
#define CMB_ELEM_CFG_REPEAT_MASK        0x00780000u
#define CMB_ELEM_CFG_DIAGNOSIS          (1u << 23)
#define CMB_ELEM_CFG_SEARCH             (1u << 24)
#define CMB_ELEM_CFG_LATER_MATCH        (1u << 25)

#define CMB_ORDER_ROW_FAST              0u
#define CMB_ORDER_COLUMN_FAST           1u
#define CMB_ORDER_BANK_FAST             2u

#define CMB_MODE_LINEAR                 0u
#define CMB_MODE_COMPLEMENT             1u
#define CMB_MODE_STRIDE                 2u

#define CMB_BG_SOLID                    0u
#define CMB_BG_CHECKERBOARD             1u
#define CMB_BG_ROW_STRIPE               2u
#define CMB_BG_COLUMN_STRIPE            3u
#define CMB_BG_USER_A                   4u
#define CMB_BG_USER_B                   5u

#define CMB_PAUSE_SELECT_NONE           0u
#define CMB_PAUSE_SELECT(n)             ((n) + 1u)

/* The field holds the repeat count minus 1 */
#define CMB_ELEM_CFG_REPEATS(count) \
  CMB_FIELD_PUT(CMB_ELEM_CFG_REPEAT, (count) - 1u)

/* ELEM_OPS: operation j is the nibble at bits 4j+3:4j */
#define CMB_OP_READ                     0x1u
#define CMB_OP_VALUE                    0x2u
#define CMB_OP_COMPARE                  0x4u
#define CMB_OP_MASKED                   0x8u
#define CMB_OP_MASK                     0xFu

#define CMB_OP_W0                       0x0u
#define CMB_OP_W1                       0x2u
#define CMB_OP_R0                       0x5u
#define CMB_OP_R1                       0x7u

/* Search elements: exact and don't-care writes, hit and walking-key searches */
#define CMB_OP_D0                       0x8u
#define CMB_OP_D1                       0xAu
#define CMB_OP_S0                       0x5u
#define CMB_OP_S1                       0x7u
#define CMB_OP_N0                       0xDu
#define CMB_OP_N1                       0xFu

#define CMB_ELEM_OP(j, op)              (((op) & CMB_OP_MASK) << (4u * (j)))

/*
 * Collar registers, reached through the ring window
 */

/* STATUS, 16 bits */
#define CMB_COLLAR_STATUS_DONE          (1u << 0)
#define CMB_COLLAR_STATUS_PASS          (1u << 1)
#define CMB_COLLAR_STATUS_FAIL          (1u << 2)
#define CMB_COLLAR_STATUS_INVALID       (1u << 3)
#define CMB_COLLAR_STATUS_REPAIR_SHIFT  4
#define CMB_COLLAR_STATUS_REPAIR_MASK   0x30u
#define CMB_COLLAR_STATUS_CLEAR         (1u << 6)
#define CMB_COLLAR_STATUS_SIGNATURE_FAIL (1u << 7)
#define CMB_COLLAR_STATUS_ALTERED       (1u << 8)
#define CMB_COLLAR_STATUS_CORRECTED     (1u << 9)

#define CMB_REPAIR_STATE_NONE           0u
#define CMB_REPAIR_STATE_PENDING        1u
#define CMB_REPAIR_STATE_APPLIED        2u
#define CMB_REPAIR_STATE_UNREPAIRABLE   3u

/* EXEC_STATUS, 64 bits */
#define CMB_EXEC_ELEMENT_SHIFT          0
#define CMB_EXEC_ELEMENT_MASK           0x000000000000001Full
#define CMB_EXEC_OPERATION_SHIFT        5
#define CMB_EXEC_OPERATION_MASK         0x00000000000000E0ull
#define CMB_EXEC_REPEAT_SHIFT           8
#define CMB_EXEC_REPEAT_MASK            0x0000000000000F00ull
#define CMB_EXEC_FAIL_ELEMENT_SHIFT     12
#define CMB_EXEC_FAIL_ELEMENT_MASK      0x000000000001F000ull
#define CMB_EXEC_FAIL_OPERATION_SHIFT   17
#define CMB_EXEC_FAIL_OPERATION_MASK    0x00000000000E0000ull
#define CMB_EXEC_FAIL_VALID             (1ull << 20)
#define CMB_EXEC_SKIPPED                (1ull << 21)
#define CMB_EXEC_ELEMENT_FAIL_SHIFT     22
#define CMB_EXEC_ELEMENT_FAIL_MASK      0x003FFFFFFFC00000ull

/* DIAGNOSIS, 64 bits */
#define CMB_DIAG_VALID                  (1ull << 0)
#define CMB_DIAG_ELEMENT_SHIFT          1
#define CMB_DIAG_ELEMENT_MASK           0x000000000000003Eull
#define CMB_DIAG_OPERATION_SHIFT        6
#define CMB_DIAG_OPERATION_MASK         0x00000000000001C0ull
#define CMB_DIAG_REPEAT_SHIFT           9
#define CMB_DIAG_REPEAT_MASK            0x0000000000001E00ull
#define CMB_DIAG_ADDRESS_SHIFT          13
#define CMB_DIAG_ADDRESS_MASK           0x000000001FFFE000ull
#define CMB_DIAG_LOW_BIT_SHIFT          29
#define CMB_DIAG_LOW_BIT_MASK           0x0000001FE0000000ull
#define CMB_DIAG_BIT_COUNT_SHIFT        37
#define CMB_DIAG_BIT_COUNT_MASK         0x00001FE000000000ull

/* SIGNATURE, CRC-32 of IEEE 802.3, whole word, no reflection */
#define CMB_SIGNATURE_POLY              0x04C11DB7u

/* ECC, 64 bits, types A, B and D */
#define CMB_ECC_CORRECTED_SHIFT         0
#define CMB_ECC_CORRECTED_MASK          0x000000000000FFFFull
#define CMB_ECC_FAILING_SHIFT           16
#define CMB_ECC_FAILING_MASK            0x00000000FFFF0000ull
#define CMB_ECC_VALID                   (1ull << 32)
#define CMB_ECC_SLICE                   (1ull << 33)
#define CMB_ECC_SYNDROME_SHIFT          34
#define CMB_ECC_SYNDROME_MASK           0x000003FC00000000ull
#define CMB_ECC_CLASS_SHIFT             42
#define CMB_ECC_CLASS_MASK              0x00000C0000000000ull
#define CMB_ECC_LATENT                  (1ull << 44)
#define CMB_ECC_ADDRESS_SHIFT           45
#define CMB_ECC_ADDRESS_MASK            0x1FFFE00000000000ull

#define CMB_ECC_CLASS_CORRECTED         1u
#define CMB_ECC_CLASS_FAILING           2u

/* RESOURCE, 64 bits */
#define CMB_RES_TYPE_SHIFT              0
#define CMB_RES_TYPE_MASK               0x0000000000000007ull
#define CMB_RES_TWO_PORT                (1ull << 3)
#define CMB_RES_BIT_MASK                (1ull << 4)
#define CMB_RES_REPAIRABLE              (1ull << 5)
#define CMB_RES_BANK_BITS_SHIFT         6
#define CMB_RES_BANK_BITS_MASK          0x00000000000000C0ull
#define CMB_RES_ROW_BITS_SHIFT          8
#define CMB_RES_ROW_BITS_MASK           0x0000000000000F00ull
#define CMB_RES_COLUMN_BITS_SHIFT       12
#define CMB_RES_COLUMN_BITS_MASK        0x0000000000003000ull
#define CMB_RES_REPAIR_SHIFT            16
#define CMB_RES_REPAIR_MASK             0x03FFFFFFFFFF0000ull

/* Repair bundle, 42 bits, as in RESOURCE and the repair registers */
#define CMB_REPAIR_BUNDLE_BITS          42u
#define CMB_BUNDLE_ROW_EN_SHIFT         0
#define CMB_BUNDLE_ROW_EN_MASK          0x00000000003ull
#define CMB_BUNDLE_ROW0_ADDR_SHIFT      2
#define CMB_BUNDLE_ROW0_ADDR_MASK       0x00000001FFCull
#define CMB_BUNDLE_ROW1_ADDR_SHIFT      13
#define CMB_BUNDLE_ROW1_ADDR_MASK       0x00000FFE000ull
#define CMB_BUNDLE_COL_EN_SHIFT         24
#define CMB_BUNDLE_COL_EN_MASK          0x00003000000ull
#define CMB_BUNDLE_COL0_IO_SHIFT        26
#define CMB_BUNDLE_COL0_IO_MASK         0x003FC000000ull
#define CMB_BUNDLE_COL1_IO_SHIFT        34
#define CMB_BUNDLE_COL1_IO_MASK         0x3FC00000000ull

/*
 * Flash window, offsets from CMB_FLASH_BASE
 */

#define CMB_FL_CTRL                     0x000u
#define CMB_FL_PROG_PULSE               0x004u
#define CMB_FL_ERASE_PULSE              0x008u
#define CMB_FL_READ_WAIT                0x00Cu
#define CMB_FL_PAUSE                    0x010u
#define CMB_FL_BUSY_TIMEOUT             0x014u
#define CMB_FL_PULSE_LIMIT              0x018u
#define CMB_FL_USER_LOW                 0x01Cu
#define CMB_FL_USER_HIGH                0x020u
#define CMB_FL_RANGE0                   0x024u
#define CMB_FL_RANGE1                   0x028u
#define CMB_FL_STEP(i)                  (0x040u + 4u * (i))
#define CMB_FL_STATUS                   0x080u
#define CMB_FL_FAIL_COUNT               0x084u
#define CMB_FL_CYCLE_LOW                0x088u
#define CMB_FL_CYCLE_HIGH               0x08Cu
#define CMB_FL_BANK_STATUS(b)           (0x090u + 16u * (b))
#define CMB_FL_ENDURANCE(b)             (0x094u + 16u * (b))
#define CMB_FL_PROG_PULSES(b)           (0x098u + 16u * (b))
#define CMB_FL_ERASE_PULSES(b)          (0x09Cu + 16u * (b))
#define CMB_FL_LOG(n, k)                (0x100u + 32u * (n) + 4u * (k))

/* FL_CTRL */
#define CMB_FL_CTRL_BANK0               (1u << 0)
#define CMB_FL_CTRL_BANK1               (1u << 1)
#define CMB_FL_CTRL_SERIES              (1u << 2)
#define CMB_FL_CTRL_RESET               0x00000003u

/* Cycle counts */
#define CMB_FL_COUNT_MASK               0x00FFFFFFu

/* FL_PULSE_LIMIT */
#define CMB_FL_PULSE_LIMIT_PROG_SHIFT   0
#define CMB_FL_PULSE_LIMIT_PROG_MASK    0x000000FFu
#define CMB_FL_PULSE_LIMIT_ERASE_SHIFT  8
#define CMB_FL_PULSE_LIMIT_ERASE_MASK   0x0000FF00u

/* FL_RANGE0, FL_RANGE1 */
#define CMB_FL_RANGE_FIRST_SHIFT        0
#define CMB_FL_RANGE_FIRST_MASK         0x0000FFFFu
#define CMB_FL_RANGE_LAST_SHIFT         16
#define CMB_FL_RANGE_LAST_MASK          0xFFFF0000u

/* FL_STEP */
#define CMB_FL_STEP_OP_SHIFT            0
#define CMB_FL_STEP_OP_MASK             0x00000007u
#define CMB_FL_STEP_PATTERN_SHIFT       3
#define CMB_FL_STEP_PATTERN_MASK        0x00000038u
#define CMB_FL_STEP_RANGE1              (1u << 6)
#define CMB_FL_STEP_DOWN                (1u << 7)
#define CMB_FL_STEP_VERIFY              (1u << 8)
#define CMB_FL_STEP_BLANK_CHECK         (1u << 9)
#define CMB_FL_STEP_TARGET_SHIFT        12
#define CMB_FL_STEP_TARGET_MASK         0x0000F000u
#define CMB_FL_STEP_COUNT_SHIFT         16
#define CMB_FL_STEP_COUNT_MASK          0xFFFF0000u

#define CMB_FL_OP_END                   0u
#define CMB_FL_OP_ERASE                 1u
#define CMB_FL_OP_PROGRAM               2u
#define CMB_FL_OP_READ                  3u
#define CMB_FL_OP_PAUSE                 4u
#define CMB_FL_OP_LOOP                  5u

#define CMB_FL_PATTERN_ONES             0u
#define CMB_FL_PATTERN_ZEROS            1u
#define CMB_FL_PATTERN_CHECKERBOARD     2u
#define CMB_FL_PATTERN_INV_CHECKERBOARD 3u
#define CMB_FL_PATTERN_USER             4u

/* FL_STATUS */
#define CMB_FL_STATUS_RESULT_SHIFT      0
#define CMB_FL_STATUS_RESULT_MASK       0x0000000Fu
#define CMB_FL_STATUS_RUNNING           (1u << 4)
#define CMB_FL_STATUS_DONE              (1u << 5)
#define CMB_FL_STATUS_LOG_OVERFLOW      (1u << 8)

#define CMB_FL_RESULT_IDLE              0u
#define CMB_FL_RESULT_RUNNING           1u
#define CMB_FL_RESULT_PASS              2u
#define CMB_FL_RESULT_FAIL              3u
#define CMB_FL_RESULT_TIMEOUT           4u
#define CMB_FL_RESULT_ABORTED           5u
#define CMB_FL_RESULT_CONFIG_ERROR      6u

/* FL_CYCLE_HIGH */
#define CMB_FL_CYCLE_HIGH_MASK          0x0000FFFFu

/* FL_BANK_STATUS */
#define CMB_FL_BANK_FAILED              (1u << 0)
#define CMB_FL_BANK_TIMED_OUT           (1u << 1)
#define CMB_FL_BANK_ABORTED             (1u << 2)
#define CMB_FL_BANK_RELEASED            (1u << 3)
#define CMB_FL_BANK_STEP_SHIFT          4
#define CMB_FL_BANK_STEP_MASK           0x000000F0u

/* Flash log word 1 and word 2 */
#define CMB_FL_LOG_CYCLE_HIGH_SHIFT     0
#define CMB_FL_LOG_CYCLE_HIGH_MASK      0x0000FFFFu
#define CMB_FL_LOG_STEP_SHIFT           16
#define CMB_FL_LOG_STEP_MASK            0x000F0000u
#define CMB_FL_LOG_BANK                 (1u << 20)
#define CMB_FL_LOG_KIND_SHIFT           21
#define CMB_FL_LOG_KIND_MASK            0x00600000u
#define CMB_FL_LOG_ADDRESS_SHIFT        0
#define CMB_FL_LOG_ADDRESS_MASK         0x0000FFFFu

#define CMB_FL_KIND_READ                0u
#define CMB_FL_KIND_PROGRAM_VERIFY      1u
#define CMB_FL_KIND_ERASE_VERIFY        2u
#define CMB_FL_KIND_BLANK_CHECK         3u

/*
 * Repair window, offsets from CMB_REPAIR_BASE
 */

#define CMB_REPAIR_CMD                  0x000u
#define CMB_REPAIR_MASK                 0x004u
#define CMB_REPAIR_STATUS               0x008u
#define CMB_REPAIR_TIMEOUT              0x00Cu
#define CMB_REPAIR_PENDING              0x010u
#define CMB_REPAIR_UNREP                0x014u
#define CMB_REPAIR_REG_LO(r)            (0x100u + 8u * (r))
#define CMB_REPAIR_REG_HI(r)            (0x104u + 8u * (r))
#define CMB_RESULT_LO(r)                (0x200u + 8u * (r))
#define CMB_RESULT_HI(r)                (0x204u + 8u * (r))
#define CMB_ANALYSIS(r)                 (0x300u + 4u * (r))

/* REPAIR_CMD */
#define CMB_REPAIR_CMD_LOAD             1u
#define CMB_REPAIR_CMD_STORE            2u
#define CMB_REPAIR_CMD_APPLY            3u
#define CMB_REPAIR_CMD_CLEAR            4u

/* REPAIR_MASK, REPAIR_PENDING, REPAIR_UNREP, REPAIR_TIMEOUT */
#define CMB_REPAIR_INDEX_MASK           0x00FFFFFFu
#define CMB_REPAIR_TIMEOUT_MASK         0x00FFFFFFu

/* REPAIR_REG_HI, RESULT_HI */
#define CMB_REPAIR_HI_MASK              0x000003FFu

/* REPAIR_STATUS */
#define CMB_REPAIR_STATUS_BUSY          (1u << 0)
#define CMB_REPAIR_STATUS_LOADED        (1u << 1)
#define CMB_REPAIR_STATUS_NO_HEADER     (1u << 2)
#define CMB_REPAIR_STATUS_CRC_ERROR     (1u << 3)
#define CMB_REPAIR_STATUS_TIMEOUT       (1u << 4)
#define CMB_REPAIR_STATUS_STORED        (1u << 5)
#define CMB_REPAIR_STATUS_LAST_CMD_SHIFT 8
#define CMB_REPAIR_STATUS_LAST_CMD_MASK 0x00000F00u

/* ANALYSIS */
#define CMB_ANALYSIS_ANALYSED           (1u << 0)
#define CMB_ANALYSIS_PENDING            (1u << 1)
#define CMB_ANALYSIS_UNREPAIRABLE       (1u << 2)
#define CMB_ANALYSIS_CAUSE_SHIFT        3
#define CMB_ANALYSIS_CAUSE_MASK         0x00000018u
#define CMB_ANALYSIS_SPARE_FAILED       (1u << 5)
#define CMB_ANALYSIS_FED                (1u << 6)
#define CMB_ANALYSIS_LIST_LEFT_SHIFT    8
#define CMB_ANALYSIS_LIST_LEFT_MASK     0x00000F00u
#define CMB_ANALYSIS_PASS_ROWS_SHIFT    12
#define CMB_ANALYSIS_PASS_ROWS_MASK     0x00003000u
#define CMB_ANALYSIS_PASS_COLS_SHIFT    14
#define CMB_ANALYSIS_PASS_COLS_MASK     0x0000C000u
#define CMB_ANALYSIS_FINAL_ROWS_SHIFT   16
#define CMB_ANALYSIS_FINAL_ROWS_MASK    0x00030000u
#define CMB_ANALYSIS_FINAL_COLS_SHIFT   18
#define CMB_ANALYSIS_FINAL_COLS_MASK    0x000C0000u

#define CMB_CAUSE_NONE                  0u
#define CMB_CAUSE_NO_FREE_SPARE         1u
#define CMB_CAUSE_LIST_FULL             2u
#define CMB_CAUSE_NO_COVER              3u

/* Fuse frame */
#define CMB_FUSE_FRAME_BITS             1040u
#define CMB_FUSE_HEADER                 0xC35Au
#define CMB_FUSE_CRC_POLY               0x1021u
#define CMB_FUSE_CRC_INIT               0xFFFFu

/*
 * TAP
 */

#define CMB_TAP_IR_LENGTH               4u
#define CMB_TAP_IR_IDCODE               0x1u
#define CMB_TAP_IR_REG_ACCESS           0x8u
#define CMB_TAP_IR_STATUS               0x9u
#define CMB_TAP_IR_BYPASS               0xFu
#define CMB_TAP_IDCODE                  0x1C3B1001u

/* REG_ACCESS scan, 49 bits */
#define CMB_TAP_REG_ACCESS_LENGTH       49u
#define CMB_TAP_REG_WRITE_BIT           0u
#define CMB_TAP_REG_ADDRESS_BIT         1u
#define CMB_TAP_REG_DATA_BIT            17u
#define CMB_TAP_REG_BUSY_BIT            0u
#define CMB_TAP_REG_DONE_BIT            1u
#define CMB_TAP_REG_ERROR_BIT           2u

#endif /* CMB_REGS_H */
