/* ========================================================================== */
/* cas_regs.h : Cascais-DSP address map and register fields                  */
/* ========================================================================== */
#ifndef CAS_REGS_H
#define CAS_REGS_H

/* -------------------------------------------------------------------------- */
/* Address map                                                                */
/* -------------------------------------------------------------------------- */
#define CAS_WIN_SIZE              0x00100000u
#define CAS_DTCM_BASE             0x00000000u
#define CAS_DTCM_SIZE_M           0x00020000u
#define CAS_DTCM_SIZE_N           0x00010000u
#define CAS_ITCM_BASE             0x00040000u
#define CAS_ITCM_SIZE             0x00010000u
#define CAS_CTRL_BASE             0x000F0000u
#define CAS_CTRL_SIZE             0x00010000u
#define CAS_PAGE_SIZE             0x00001000u

#define CAS_SYS_BASE              (CAS_CTRL_BASE + 0x0000u)
#define CAS_DBG_BASE              (CAS_CTRL_BASE + 0x1000u)
#define CAS_LOOP_BASE             (CAS_CTRL_BASE + 0x3000u)
#define CAS_MPU_BASE              (CAS_CTRL_BASE + 0x4000u)
#define CAS_TRAP_BASE             (CAS_CTRL_BASE + 0x5000u)
#define CAS_IRQ_BASE              (CAS_CTRL_BASE + 0x6000u)
#define CAS_DMA_BASE              (CAS_CTRL_BASE + 0x8000u)

/* -------------------------------------------------------------------------- */
/* SYS page                                                                   */
/* -------------------------------------------------------------------------- */
#define CAS_SYS_ID                0x000u
#define CAS_SYS_CTRL              0x004u
#define CAS_SYS_STATUS            0x008u
#define CAS_SYS_START_PC          0x00Cu
#define CAS_SYS_HIRQ_STATUS       0x010u
#define CAS_SYS_HIRQ_ENABLE       0x014u
#define CAS_SYS_DOORBELL_H        0x018u
#define CAS_SYS_DOORBELL_C        0x01Cu
#define CAS_SYS_FAULT_ADDR        0x020u
#define CAS_SYS_FAULT_SYND        0x024u
#define CAS_SYS_HOST_DOMAIN       0x028u
#define CAS_SYS_ARB_WEIGHT(r)     (0x040u + 4u * (r))
#define CAS_SYS_ARB_BOUND(r)      (0x050u + 4u * (r))
#define CAS_SYS_ECC_CTRL          0x080u
#define CAS_SYS_ECC_STATUS        0x084u
#define CAS_SYS_ECC_COUNT         0x088u
#define CAS_SYS_ECC_ADDR          0x08Cu
#define CAS_SYS_ECC_INFO          0x090u
#define CAS_SYS_ECC_INJ_DATA      0x094u
#define CAS_SYS_ECC_INJ_CTRL      0x098u
#define CAS_SYS_ICACHE_CTRL       0x100u
#define CAS_SYS_ICACHE_INV        0x104u
#define CAS_SYS_ICACHE_INV_ADDR   0x108u
#define CAS_SYS_ICACHE_HITS       0x10Cu
#define CAS_SYS_ICACHE_MISSES     0x110u

#define CAS_SYS_ID_VALUE          0xCA5D0100u
#define CAS_SYS_START_PC_RESET    0x00040000u

#define CAS_SYS_CTRL_CORE_RESET   (1u << 0)

#define CAS_SYS_STATUS_HALTED     (1u << 0)
#define CAS_SYS_STATUS_FAULT      (1u << 1)
#define CAS_SYS_STATUS_CORE_IN_RESET (1u << 2)
#define CAS_SYS_STATUS_CAUSE_SHIFT 4
#define CAS_SYS_STATUS_CAUSE_MASK (3u << 4)

#define CAS_HIRQ_FAULT            (1u << 0)
#define CAS_HIRQ_DOORBELL         (1u << 1)
#define CAS_HIRQ_HALTED           (1u << 2)
#define CAS_HIRQ_DMA_DONE(n)      (1u << (4 + (n)))
#define CAS_HIRQ_DMA_ERR(n)       (1u << (8 + (n)))
#define CAS_HIRQ_ECC_CORRECTED    (1u << 12)
#define CAS_HIRQ_ECC_UNCORRECTABLE (1u << 13)

/* DTCM error correction */
#define CAS_ECC_CTRL_CHECK        (1u << 0)
#define CAS_ECC_STATUS_CORRECTED  (1u << 0)
#define CAS_ECC_STATUS_UNCORRECTABLE (1u << 1)
#define CAS_ECC_COUNT_MAX         0xFFFFu
#define CAS_ECC_INFO_SYNDROME_MASK 0x7Fu
#define CAS_ECC_INFO_REQ_SHIFT    8
#define CAS_ECC_INFO_REQ_MASK     (3u << 8)
#define CAS_ECC_INFO_UNCORRECTABLE (1u << 16)
#define CAS_ECC_INJ_CHECK_MASK    0x7Fu
#define CAS_ECC_INJ_REQ_SHIFT     8
#define CAS_ECC_INJ_REQ_MASK      (3u << 8)
#define CAS_ECC_INJ_ARM           (1u << 16)
#define CAS_ECC_REQ_LS0           0u
#define CAS_ECC_REQ_LS1           1u
#define CAS_ECC_REQ_DMA           2u
#define CAS_ECC_REQ_HOST          3u

/* Instruction cache */
#define CAS_ICACHE_CTRL_ENABLE    (1u << 0)
#define CAS_ICACHE_INV_ALL        (1u << 0)
#define CAS_ICACHE_LINE_BYTES     32u

#define CAS_DOORBELL              (1u << 0)

#define CAS_FAULT_SYND_VALID      (1u << 31)
#define CAS_FAULT_SYND_FIRST_SHIFT 8
#define CAS_FAULT_SYND_FIRST_MASK (0x1Fu << 8)
#define CAS_FAULT_SYND_SECOND_MASK 0x1Fu

#define CAS_HOST_DOMAIN_MASK      0x7u

#define CAS_ARB_LS0               0
#define CAS_ARB_LS1               1
#define CAS_ARB_DMA               2
#define CAS_ARB_HOST              3
#define CAS_ARB_WEIGHT_MASK       0xFu
#define CAS_ARB_WEIGHT_RESET      1u
#define CAS_ARB_BOUND_MASK        0x3Fu
#define CAS_ARB_BOUND_RESET       8u
#define CAS_ARB_BOUND_MIN         7u

/* -------------------------------------------------------------------------- */
/* DBG page                                                                   */
/* -------------------------------------------------------------------------- */
#define CAS_DBG_CTRL              0x000u
#define CAS_DBG_STATUS            0x004u
#define CAS_DBG_PC                0x008u
#define CAS_DBG_BP_ADDR(i)        (0x010u + 8u * (i))
#define CAS_DBG_BP_CTRL(i)        (0x014u + 8u * (i))
#define CAS_DBG_REG_SEL           0x040u
#define CAS_DBG_REG_DATA          0x044u
#define CAS_DBG_BREAKPOINTS       4

#define CAS_DBG_CTRL_HALT         (1u << 0)
#define CAS_DBG_CTRL_RESUME       (1u << 1)
#define CAS_DBG_CTRL_STEP         (1u << 2)

#define CAS_DBG_STATUS_HALTED     (1u << 0)
#define CAS_DBG_STATUS_CAUSE_SHIFT 1
#define CAS_DBG_STATUS_CAUSE_MASK (3u << 1)
#define CAS_HALT_RESET            0u
#define CAS_HALT_DEBUG            1u
#define CAS_HALT_STEP             2u
#define CAS_HALT_BREAK            3u

#define CAS_DBG_BP_ENABLE         (1u << 0)

#define CAS_DBG_REG_CLASS_SHIFT   0
#define CAS_DBG_REG_CLASS_MASK    0x7u
#define CAS_DBG_REG_INDEX_SHIFT   4
#define CAS_DBG_REG_INDEX_MASK    (0x1Fu << 4)
#define CAS_DBG_REG_WORD_SHIFT    12
#define CAS_DBG_REG_WORD_MASK     (0x3u << 12)
#define CAS_DBG_REG_SCALAR        0u
#define CAS_DBG_REG_VECTOR        1u
#define CAS_DBG_REG_PRED          2u
#define CAS_DBG_REG_CSR           3u
#define CAS_DBG_REG_QPP           4u
#define CAS_DBG_REG_SEL_VALUE(cls, idx, word) \
  (((cls) & 0x7u) | (((idx) & 0x1Fu) << 4) | (((word) & 0x3u) << 12))

/* QPP engine words, CLASS 4 */
#define CAS_DBG_QPP_ENGINE_SHIFT  4
#define CAS_DBG_QPP_INDEX(q, w)   ((((q) & 0x1u) << 4) | ((w) & 0xFu))
#define CAS_DBG_QPP_BASE          0u
#define CAS_DBG_QPP_KE            1u
#define CAS_DBG_QPP_P(i)          (2u + (i))
#define CAS_DBG_QPP_H(i)          (6u + (i))
#define CAS_DBG_QPP_WORDS         10u

/* Two 13-bit fields a word, as in QSETB rs2 and QGETB rd+1 */
#define CAS_QPP_FIELD_MASK        0x1FFFu
#define CAS_QPP_HIGH_SHIFT        16
#define CAS_QPP_PAIR(high, low) \
  ((((high) & CAS_QPP_FIELD_MASK) << CAS_QPP_HIGH_SHIFT) | ((low) & CAS_QPP_FIELD_MASK))

/* -------------------------------------------------------------------------- */
/* LOOP page                                                                  */
/* -------------------------------------------------------------------------- */
#define CAS_LOOP_STRIDE           0x010u
#define CAS_LOOP_START(n)         (0x000u + CAS_LOOP_STRIDE * (n))
#define CAS_LOOP_END(n)           (0x004u + CAS_LOOP_STRIDE * (n))
#define CAS_LOOP_COUNT(n)         (0x008u + CAS_LOOP_STRIDE * (n))
#define CAS_LOOP_MODE(n)          (0x00Cu + CAS_LOOP_STRIDE * (n))

#define CAS_LOOP_MODE_ACTIVE      (1u << 0)
#define CAS_LOOP_MODE_ELEMENT     (1u << 1)
#define CAS_LOOP_LANES            8u

/* -------------------------------------------------------------------------- */
/* MPU page                                                                   */
/* -------------------------------------------------------------------------- */
#define CAS_MPU_CTRL              0x000u
#define CAS_MPU_REGIONS           16
#define CAS_MPU_RGN_STRIDE        0x010u
#define CAS_MPU_RGN_BASE(i)       (0x100u + CAS_MPU_RGN_STRIDE * (i))
#define CAS_MPU_RGN_LIMIT(i)      (0x104u + CAS_MPU_RGN_STRIDE * (i))
#define CAS_MPU_RGN_SUP(i)        (0x108u + CAS_MPU_RGN_STRIDE * (i))
#define CAS_MPU_RGN_USER(i)       (0x10Cu + CAS_MPU_RGN_STRIDE * (i))

#define CAS_MPU_CTRL_ENABLE       (1u << 0)
#define CAS_MPU_CTRL_LOCK         (1u << 1)
#define CAS_MPU_GRANULE           64u
#define CAS_MPU_RGN_ENABLE        (1u << 0)
#define CAS_MPU_RGN_ADDR_MASK     0xFFFFFFC0u
#define CAS_MPU_PERM_R            (1u << 0)
#define CAS_MPU_PERM_W            (1u << 1)
#define CAS_MPU_PERM_X            (1u << 2)
#define CAS_MPU_USER_SHIFT(d)     (3u * (d))
#define CAS_MPU_DOMAINS           8

/* -------------------------------------------------------------------------- */
/* TRAP page                                                                  */
/* -------------------------------------------------------------------------- */
#define CAS_TRAP_EPC              0x000u
#define CAS_TRAP_CAUSE            0x004u
#define CAS_TRAP_TVAL             0x008u
#define CAS_TRAP_STATUS           0x00Cu
#define CAS_TRAP_TVEC             0x010u
#define CAS_TRAP_DOMAIN           0x014u
#define CAS_TRAP_SCRATCH          0x018u

#define CAS_TRAP_CAUSE_INTERRUPT  (1u << 31)
#define CAS_TRAP_CAUSE_MASK       0x1Fu
#define CAS_TRAP_STATUS_IE        (1u << 0)
#define CAS_TRAP_STATUS_PIE       (1u << 1)
#define CAS_TRAP_STATUS_PRIV      (1u << 2)
#define CAS_TRAP_STATUS_PPRIV     (1u << 3)
#define CAS_TRAP_STATUS_PDOMAIN_SHIFT 8
#define CAS_TRAP_STATUS_PDOMAIN_MASK  (0x7u << 8)
#define CAS_TRAP_DOMAIN_MASK      0x7u

/* Trap causes, in CAUSE bits 4:0 */
#define CAS_CAUSE_ILLEGAL         1u
#define CAS_CAUSE_PRIVILEGED      2u
#define CAS_CAUSE_FETCH_FAULT     3u
#define CAS_CAUSE_MISALIGNED      4u
#define CAS_CAUSE_LOAD_FAULT      5u
#define CAS_CAUSE_STORE_FAULT     6u
#define CAS_CAUSE_MMIO_FAULT      7u
#define CAS_CAUSE_TRAP            8u
#define CAS_CAUSE_MPU_CONFLICT    9u
#define CAS_CAUSE_NEST_FAULT      10u
#define CAS_CAUSE_QPP_FAULT       11u
#define CAS_CAUSE_DATA_ERROR      12u
#define CAS_CAUSE_FETCH_ERROR     13u

/* -------------------------------------------------------------------------- */
/* IRQ page                                                                   */
/* -------------------------------------------------------------------------- */
#define CAS_IRQ_PENDING           0x000u
#define CAS_IRQ_ENABLE            0x004u
#define CAS_IRQ_LEVEL             0x008u
#define CAS_IRQ_ACTIVE            0x00Cu
#define CAS_IRQ_PRIO(n)           (0x010u + 4u * (n))

#define CAS_IRQ_SOURCES           26
#define CAS_IRQ_SRC_EXT(n)        (n)
#define CAS_IRQ_SRC_DMA_DONE(n)   (16 + (n))
#define CAS_IRQ_SRC_DMA_ERR(n)    (20 + (n))
#define CAS_IRQ_SRC_DOORBELL      24
#define CAS_IRQ_SRC_ECC           25
#define CAS_IRQ_BIT(s)            (1u << (s))
#define CAS_IRQ_EXT_MASK          0x0000FFFFu
#define CAS_IRQ_LATCHED_MASK      0x01FF0000u
#define CAS_IRQ_ECC_MASK          0x02000000u

#define CAS_IRQ_LEVEL_MASK        0xFu
#define CAS_IRQ_DEPTH_SHIFT       8
#define CAS_IRQ_DEPTH_MASK        (0xFu << 8)
#define CAS_IRQ_ACTIVE_MASK       0x0000FFFEu

/* Priority of source s in IRQ_PRIO[s / 8] */
#define CAS_IRQ_PRIO_REG(s)       CAS_IRQ_PRIO((s) / 8)
#define CAS_IRQ_PRIO_SHIFT(s)     (4u * ((s) % 8))
#define CAS_IRQ_PRIO_MASK         0xFu

/* -------------------------------------------------------------------------- */
/* DMA page                                                                   */
/* -------------------------------------------------------------------------- */
#define CAS_DMA_CHANNELS          4
#define CAS_DMA_STRIDE            0x040u
#define CAS_DMA_CTRL(n)           (0x000u + CAS_DMA_STRIDE * (n))
#define CAS_DMA_STATUS(n)         (0x004u + CAS_DMA_STRIDE * (n))
#define CAS_DMA_DESC_PTR(n)       (0x008u + CAS_DMA_STRIDE * (n))
#define CAS_DMA_CUR_DESC(n)       (0x00Cu + CAS_DMA_STRIDE * (n))
#define CAS_DMA_ERR_ADDR(n)       (0x010u + CAS_DMA_STRIDE * (n))
#define CAS_DMA_DOMAIN(n)         (0x014u + CAS_DMA_STRIDE * (n))
#define CAS_DMA_WEIGHT(n)         (0x018u + CAS_DMA_STRIDE * (n))

#define CAS_DMA_CTRL_START        (1u << 0)
#define CAS_DMA_CTRL_ABORT        (1u << 1)

#define CAS_DMA_STATUS_BUSY       (1u << 0)
#define CAS_DMA_STATUS_DONE       (1u << 1)
#define CAS_DMA_STATUS_ERROR      (1u << 2)
#define CAS_DMA_STATUS_CAUSE_SHIFT 8
#define CAS_DMA_STATUS_CAUSE_MASK (0xFu << 8)

#define CAS_DMA_CAUSE_NONE        0u
#define CAS_DMA_CAUSE_ABORT       1u
#define CAS_DMA_CAUSE_DESC_PTR    2u
#define CAS_DMA_CAUSE_FORMAT      3u
#define CAS_DMA_CAUSE_RANGE       4u
#define CAS_DMA_CAUSE_MPU_DTCM    5u
#define CAS_DMA_CAUSE_MPU_SYSTEM  6u
#define CAS_DMA_CAUSE_BUS_READ    7u
#define CAS_DMA_CAUSE_BUS_WRITE   8u
#define CAS_DMA_CAUSE_DATA_ERROR  9u

#define CAS_DMA_DOMAIN_MASK       0x7u
#define CAS_DMA_WEIGHT_MASK       0xFu
#define CAS_DMA_WEIGHT_RESET      1u

/* Descriptor, 32 bytes at an 8-byte aligned DTCM address */
#define CAS_DMA_DESC_BYTES        32u
#define CAS_DMA_DESC_DIR_TO_DTCM  (1u << 0)
#define CAS_DMA_DESC_IRQ          (1u << 1)
#define CAS_DMA_DESC_LAST         (1u << 2)

typedef struct {
  unsigned int src;
  unsigned int dst;
  unsigned int row_len;
  unsigned int row_count;
  unsigned int src_stride;
  unsigned int dst_stride;
  unsigned int ctrl;
  unsigned int next;
} cas_dma_desc_t;

/* -------------------------------------------------------------------------- */
/* Register access                                                            */
/* -------------------------------------------------------------------------- */
#define CAS_REG(base, offset)     (*(volatile unsigned int *)((base) + (offset)))

#endif /* CAS_REGS_H */
