/* Hauyne LLC register map: byte offsets from the APB base, 32-bit registers */
#ifndef HYL_LLC_REGS_H
#define HYL_LLC_REGS_H

/* Identification */
#define HYL_LLC_ID                  0x000u
#define HYL_LLC_ID_VALUE            0x48590100u
#define HYL_LLC_ID_PART_MASK        0xffff0000u
#define HYL_LLC_ID_PART_SHIFT       16
#define HYL_LLC_ID_MAJOR_MASK       0x0000ff00u
#define HYL_LLC_ID_MAJOR_SHIFT      8
#define HYL_LLC_ID_MINOR_MASK       0x000000ffu
#define HYL_LLC_ID_MINOR_SHIFT      0

/* Way masks, one bit per way. A class mask of zero and an I/O mask without
 * one or two bits set are refused with PSLVERR. */
#define HYL_LLC_NUM_COS             4
#define HYL_LLC_COS_MASK(cos)       (0x010u + 4u * (unsigned)(cos))
#define HYL_LLC_IO_MASK             0x020u
#define HYL_LLC_WAY_MASK            0x0000ffffu
#define HYL_LLC_COS_MASK_RESET      0x0000ffffu
#define HYL_LLC_IO_MASK_RESET       0x00000003u

/* Insertion mode */
#define HYL_LLC_REPL_MODE           0x024u
#define HYL_LLC_REPL_MODE_MASK      0x00000003u
#define HYL_LLC_REPL_MODE_SRRIP     0u
#define HYL_LLC_REPL_MODE_BRRIP     1u
#define HYL_LLC_REPL_MODE_DRRIP     2u

/* Interrupt status (write one to clear) and enable */
#define HYL_LLC_IRQ_STATUS          0x030u
#define HYL_LLC_IRQ_ENABLE          0x034u
#define HYL_LLC_IRQ_ECC_UNCORR      0x00000001u
#define HYL_LLC_IRQ_MEM_WR_ERR      0x00000002u

/* Interrupt cause: a maintenance operation finished */
#define HYL_LLC_IRQ_MAINT_DONE      0x00000004u

/* Maintenance control. Writes to the control and operand registers are
 * refused with PSLVERR while BUSY is set, and so is a start whose operands
 * fall outside the cache or whose first set or line is above the last. */
#define HYL_LLC_MAINT_CTRL          0x040u
#define HYL_LLC_MAINT_CTRL_START    0x00000001u
#define HYL_LLC_MAINT_CTRL_FLUSH    0x00000002u
#define HYL_LLC_MAINT_CTRL_RANGE    0x00000004u

#define HYL_LLC_MAINT_STATUS        0x044u
#define HYL_LLC_MAINT_STATUS_BUSY   0x00000001u
#define HYL_LLC_MAINT_STATUS_DONE   0x00000002u
#define HYL_LLC_MAINT_STATUS_WR_ERR 0x00000004u

/* Set-and-way operands */
#define HYL_LLC_NUM_SETS            1024u
#define HYL_LLC_NUM_FILTER_WAYS     12u
#define HYL_LLC_MAINT_SETS          0x048u
#define HYL_LLC_MAINT_FIRST_SET_MASK  0x0000ffffu
#define HYL_LLC_MAINT_FIRST_SET_SHIFT 0
#define HYL_LLC_MAINT_LAST_SET_MASK   0xffff0000u
#define HYL_LLC_MAINT_LAST_SET_SHIFT  16
#define HYL_LLC_MAINT_WAYS          0x04cu
#define HYL_LLC_MAINT_LLC_WAYS_MASK     0x0000ffffu
#define HYL_LLC_MAINT_LLC_WAYS_SHIFT    0
#define HYL_LLC_MAINT_FILTER_WAYS_MASK  0x0fff0000u
#define HYL_LLC_MAINT_FILTER_WAYS_SHIFT 16

/* Range operands, line addresses (PA[47:6]) split into low and high words */
#define HYL_LLC_MAINT_START_LO      0x050u
#define HYL_LLC_MAINT_START_HI      0x054u
#define HYL_LLC_MAINT_END_LO        0x058u
#define HYL_LLC_MAINT_END_HI        0x05cu
#define HYL_LLC_MAINT_LINE_HI_MASK  0x000003ffu
#define HYL_LLC_LINE_SHIFT          6

/* Memory write errors, all slices, saturating */
#define HYL_LLC_MEM_WR_ERR_COUNT    0x060u
#define HYL_LLC_COUNT16_MASK        0x0000ffffu

/* Event counters, 32 bits, wrapping; counter i sums event i over all slices */
#define HYL_LLC_NUM_EVENTS          8
#define HYL_LLC_EVT_COUNT(i)        (0x080u + 4u * (unsigned)(i))
#define HYL_LLC_EVT_READ_HIT        0
#define HYL_LLC_EVT_READ_MISS       1
#define HYL_LLC_EVT_SNOOP           2
#define HYL_LLC_EVT_WRITE_BACK      3
#define HYL_LLC_EVT_MEM_READ        4
#define HYL_LLC_EVT_MEM_WRITE       5
#define HYL_LLC_EVT_ECC_CORRECTED   6
#define HYL_LLC_EVT_PARK            7

/* Per-slice ECC logs */
#define HYL_LLC_NUM_SLICES          8
#define HYL_LLC_ECC_COUNT(slice)    (0x100u + 8u * (unsigned)(slice))
#define HYL_LLC_ECC_LOG(slice)      (0x104u + 8u * (unsigned)(slice))
#define HYL_LLC_ECC_CORRECTED_MASK  0x0000ffffu
#define HYL_LLC_ECC_CORRECTED_SHIFT 0
#define HYL_LLC_ECC_UNCORR_MASK     0xffff0000u
#define HYL_LLC_ECC_UNCORR_SHIFT    16
#define HYL_LLC_ECC_LOG_ROW_MASK    0x00001fffu
#define HYL_LLC_ECC_LOG_ROW_SHIFT   0
#define HYL_LLC_ECC_LOG_BANK_MASK   0x00030000u
#define HYL_LLC_ECC_LOG_BANK_SHIFT  16
#define HYL_LLC_ECC_LOG_VALID       0x80000000u

#endif /* HYL_LLC_REGS_H */
