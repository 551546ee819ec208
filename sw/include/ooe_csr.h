#ifndef OOE_CSR_H
#define OOE_CSR_H

/* CSR ADDRESSES */
#define OOE_CSR_CYCLE          0xC00
#define OOE_CSR_TIME           0xC01
#define OOE_CSR_INSTRET        0xC02
#define OOE_CSR_MSTATUS        0x300
#define OOE_CSR_MISA           0x301
#define OOE_CSR_MIE            0x304
#define OOE_CSR_MTVEC          0x305
#define OOE_CSR_MCOUNTEREN     0x306
#define OOE_CSR_MCOUNTINHIBIT  0x320
#define OOE_CSR_MSCRATCH       0x340
#define OOE_CSR_MEPC           0x341
#define OOE_CSR_MCAUSE         0x342
#define OOE_CSR_MTVAL          0x343
#define OOE_CSR_MIP            0x344
#define OOE_CSR_MCYCLE         0xB00
#define OOE_CSR_MINSTRET       0xB02
#define OOE_CSR_MVENDORID      0xF11
#define OOE_CSR_MARCHID        0xF12
#define OOE_CSR_MIMPID         0xF13
#define OOE_CSR_MHARTID        0xF14
#define OOE_CSR_MSPECCTL       0x7C0
#define OOE_CSR_MOOESTATUS     0x7C1
#define OOE_CSR_MHPMCOUNTER(n) (0xB00 + (n))   /* n = 3 to 31 */
#define OOE_CSR_MHPMEVENT(n)   (0x320 + (n))   /* n = 3 to 31, read only in effect */

/* MSTATUS */
#define OOE_MSTATUS_MIE        (1ULL << 3)
#define OOE_MSTATUS_MPIE       (1ULL << 7)
#define OOE_MSTATUS_MPP_SHIFT  11
#define OOE_MSTATUS_MPP_MASK   (3ULL << 11)
#define OOE_MSTATUS_MPP_U      (0ULL << 11)
#define OOE_MSTATUS_MPP_M      (3ULL << 11)
#define OOE_MSTATUS_MPRV       (1ULL << 17)
#define OOE_MSTATUS_TW         (1ULL << 21)
#define OOE_MSTATUS_UXL_SHIFT  32
#define OOE_MSTATUS_UXL_MASK   (3ULL << 32)

/* MISA, read-only */
#define OOE_MISA_VALUE         0x8000000000101101ULL

/* MIE AND MIP */
#define OOE_IRQ_MSI            3
#define OOE_IRQ_MTI            7
#define OOE_IRQ_MEI            11
#define OOE_IRQ_BUS_ERROR      16
#define OOE_MIP_MSIP           (1ULL << OOE_IRQ_MSI)
#define OOE_MIP_MTIP           (1ULL << OOE_IRQ_MTI)
#define OOE_MIP_MEIP           (1ULL << OOE_IRQ_MEI)
#define OOE_MIP_BUS_ERROR      (1ULL << OOE_IRQ_BUS_ERROR)
#define OOE_MIE_MASK           (OOE_MIP_MSIP | OOE_MIP_MTIP | OOE_MIP_MEIP | OOE_MIP_BUS_ERROR)

/* MTVEC */
#define OOE_MTVEC_MODE_DIRECT  0ULL
#define OOE_MTVEC_MODE_VECTORED 1ULL
#define OOE_MTVEC_BASE_MASK    (~3ULL)

/* MCAUSE */
#define OOE_MCAUSE_INTERRUPT   (1ULL << 63)
#define OOE_MCAUSE_CODE_MASK   0x1FULL
#define OOE_EXC_INSN_MISALIGNED  0
#define OOE_EXC_INSN_ACCESS      1
#define OOE_EXC_ILLEGAL          2
#define OOE_EXC_BREAKPOINT       3
#define OOE_EXC_LOAD_MISALIGNED  4
#define OOE_EXC_LOAD_ACCESS      5
#define OOE_EXC_STORE_MISALIGNED 6
#define OOE_EXC_STORE_ACCESS     7
#define OOE_EXC_ECALL_U          8
#define OOE_EXC_ECALL_M          11

/* MCOUNTEREN AND MCOUNTINHIBIT */
#define OOE_COUNTER_CY         (1ULL << 0)
#define OOE_COUNTER_TM         (1ULL << 1)
#define OOE_COUNTER_IR         (1ULL << 2)

/* PERFORMANCE COUNTERS, mhpmcounter number and event */
#define OOE_HPM_ISSUES           3   /* rows selected, all queues */
#define OOE_HPM_REISSUES         4   /* rows reissued, all queues */
#define OOE_HPM_MISSPECULATED    5   /* tags misspeculated */
#define OOE_HPM_HIT_SPEC         6   /* loads given a tag as hit-speculated */
#define OOE_HPM_PREDICTED        7   /* loads given a tag as predicted */
#define OOE_HPM_PREDICT_PASS     8   /* predicted loads whose check passed */
#define OOE_HPM_ORDER_FLUSH      9   /* commit-time flushes with reason ORDER */
#define OOE_HPM_THROTTLED        10  /* cycles at throttle level 1 or 2 */
#define OOE_HPM_MISS_STALL       11  /* cycles stalled on a data-cache miss */
#define OOE_HPM_FIRST            3
#define OOE_HPM_LAST             11
#define OOE_HPM_EVENT(n)         ((n) - 2)  /* what mhpmevent<n> reads */
#define OOE_COUNTER_HPM(n)       (1ULL << (n))  /* mcountinhibit bit */
#define OOE_COUNTER_HPM_ALL      0xFF8ULL

/* MSPECCTL */
#define OOE_SPECCTL_NO_ADDR_PRED  (1ULL << 0)
#define OOE_SPECCTL_NO_HIT_SPEC   (1ULL << 1)
#define OOE_SPECCTL_RESERVE_SHIFT 4
#define OOE_SPECCTL_RESERVE_MASK  (0xFULL << 4)
#define OOE_SPECCTL_RESET         0x20ULL
#define OOE_SPECCTL_OFF           0x23ULL  /* both disabled, reserve 2 */

/* MOOESTATUS */
#define OOE_STATUS_WRITE_ERROR (1ULL << 0)
#define OOE_STATUS_FILL_ERROR  (1ULL << 1)

#endif
