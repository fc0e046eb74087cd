/* Penstemon-TLB registers */

#ifndef PST_REGS_H
#define PST_REGS_H

/* Global register offsets from the block base */
#define PST_REG_ID 0x000u
#define PST_REG_CONFIG 0x004u
#define PST_REG_CTRL 0x008u
#define PST_REG_WALK_TIMEOUT 0x00Cu
#define PST_REG_RETRY_LIMIT 0x010u
#define PST_REG_SCRUB_INTERVAL 0x014u
#define PST_REG_IRQ_STATUS 0x020u
#define PST_REG_IRQ_ENABLE 0x024u
#define PST_REG_ERRLOG_INFO 0x030u
#define PST_REG_ERRLOG_ADDR_LO 0x034u
#define PST_REG_ERRLOG_ADDR_HI 0x038u
#define PST_REG_ERRLOG_CLEAR 0x03Cu
#define PST_REG_COUNT(cls) (0x040u + 4u * (unsigned)(cls))
#define PST_REG_CANCEL_COUNT 0x060u

/* Per-core context blocks */
#define PST_CORE_BASE(core) (0x100u + 0x40u * (unsigned)(core))
#define PST_CORE_MODE 0x00u
#define PST_CORE_VMID 0x04u
#define PST_CORE_PCID 0x08u
#define PST_CORE_ASID 0x0Cu
#define PST_CORE_GROOT_LO 0x10u
#define PST_CORE_GROOT_HI 0x14u
#define PST_CORE_HROOT_LO 0x18u
#define PST_CORE_HROOT_HI 0x1Cu
#define PST_CORE_S2ROOT_LO 0x20u
#define PST_CORE_S2ROOT_HI 0x24u
#define PST_CORE_COMMIT 0x28u
#define PST_CORE_REG(core, reg) (PST_CORE_BASE(core) + (reg))

/* Identification */
#define PST_ID_VALUE 0x50535401u

/* CONFIG fields */
#define PST_CONFIG_CORES_SHIFT 0
#define PST_CONFIG_CORES_MASK 0x000000FFu
#define PST_CONFIG_SLICES_SHIFT 8
#define PST_CONFIG_SLICES_MASK 0x0000FF00u
#define PST_CONFIG_WALKERS_SHIFT 16
#define PST_CONFIG_WALKERS_MASK 0x00FF0000u

/* CTRL fields */
#define PST_CTRL_SCRUB_EN 0x00000001u
#define PST_CTRL_RESET 0x00000001u

/* Walk timeout in cycles, zero disables */
#define PST_WALK_TIMEOUT_MASK 0x000FFFFFu
#define PST_WALK_TIMEOUT_RESET 65536u

/* Update retry limit */
#define PST_RETRY_LIMIT_MASK 0x000000FFu
#define PST_RETRY_LIMIT_RESET 16u

/* Scrub interval in cycles per set, zero is reserved */
#define PST_SCRUB_INTERVAL_MASK 0x0000FFFFu
#define PST_SCRUB_INTERVAL_RESET 1024u

/* Error classes, one bit each in IRQ_STATUS and IRQ_ENABLE */
#define PST_RAS_L1_PARITY 0u
#define PST_RAS_L2_PARITY 1u
#define PST_RAS_PWC_PARITY 2u
#define PST_RAS_POISON 3u
#define PST_RAS_TIMEOUT 4u
#define PST_RAS_UPDATE 5u
#define PST_RAS_APB 6u
#define PST_RAS_INV_TYPE 7u
#define PST_RAS_NUM_CLASSES 8u
#define PST_IRQ_BIT(cls) (1u << (cls))
#define PST_IRQ_MASK 0x000000FFu

/* Error sources in ERRLOG_INFO */
#define PST_SRC_L1 0u
#define PST_SRC_L2 1u
#define PST_SRC_PWC 2u
#define PST_SRC_WALK 3u
#define PST_SRC_CSR 4u
#define PST_SRC_SDN 5u

/* ERRLOG_INFO fields */
#define PST_ERRLOG_VALID 0x00000001u
#define PST_ERRLOG_OVERFLOW 0x00000002u
#define PST_ERRLOG_CLASS_SHIFT 4
#define PST_ERRLOG_CLASS_MASK 0x00000070u
#define PST_ERRLOG_SRC_SHIFT 8
#define PST_ERRLOG_SRC_MASK 0x00000700u
#define PST_ERRLOG_CORE_SHIFT 12
#define PST_ERRLOG_CORE_MASK 0x00007000u
#define PST_ERRLOG_ADDR_HI_MASK 0x0000FFFFu
#define PST_ERRLOG_CLEAR_BIT 0x00000001u

/* MODE values */
#define PST_MODE_MASK 0x00000003u
#define PST_MODE_HOST 0u
#define PST_MODE_NESTED 1u
#define PST_MODE_S2OFF 2u

/* Context field masks */
#define PST_VMID_MASK 0x0000FFFFu
#define PST_PCID_MASK 0x00000FFFu
#define PST_ASID_MASK 0x00000FFFu
#define PST_ROOT_LO_MASK 0xFFFFF000u
#define PST_ROOT_HI_MASK 0x0000FFFFu
#define PST_COMMIT_BIT 0x00000001u

/* Split a 48-bit table root into its two register words */
#define PST_ROOT_LO(root) ((unsigned)((root) & 0xFFFFF000ull))
#define PST_ROOT_HI(root) ((unsigned)(((root) >> 32) & 0xFFFFull))

#endif /* PST_REGS_H */
