/*
 * Axial-L2C small driver: initialization, partition way masks, prefetch and write-back
 * attributes, the scratchpad split with its hardware drain, maintenance commands and their
 * completion status, the error record queue and its counters, error injection and the
 * performance monitor. The sequences are those of doc/registers.rst, "Software sequences".
 *
 * The field masks and positions come from the generated header axl_l2c_regs.h (PeakRDL, from
 * rtl/regs/axl_l2c_regs.rdl). The register offsets are the AXL_L2C_REG_* constants below; the
 * driver checks each against the generated layout with a static assertion. Every register
 * access is one 32-bit volatile load or store at base + offset (the block answers PSLVERR to an
 * access with PADDR[1:0] != 0, and a byte write would leave the other bytes of a command
 * register as they were); the generated layout struct, which is packed, is never used for an
 * access. The driver checks every precondition the hardware would answer with PSLVERR before
 * the access, so that a correct call never produces a bus error. Waits poll with an iteration
 * limit given at init and return AXL_L2C_ETIMEOUT when it runs out. Not reentrant: callers
 * serialize (the error service is meant for the error interrupt handler).
 */
#ifndef AXL_L2C_H
#define AXL_L2C_H

#include <stdint.h>

#include "axl_l2c_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define AXL_L2C_OK        0
#define AXL_L2C_ENODEV    (-1) /* ID or major version mismatch */
#define AXL_L2C_EINVAL    (-2) /* argument outside the configuration or the rules */
#define AXL_L2C_ETIMEOUT  (-3) /* poll limit reached */
#define AXL_L2C_EBUSY     (-4) /* a command, drain or injection is in progress */
#define AXL_L2C_EIO       (-5) /* a maintenance command completed with an error */

/* Field access with the generated masks and positions: AXL_L2C_GET(v, MNT_STATUS__BUSY). */
#define AXL_L2C_GET(val, field) \
    (((uint32_t)(val) & (uint32_t)AXL_L2C_REGS__##field##_bm) >> AXL_L2C_REGS__##field##_bp)
#define AXL_L2C_PUT(val, field) \
    (((uint32_t)(val) << AXL_L2C_REGS__##field##_bp) & (uint32_t)AXL_L2C_REGS__##field##_bm)
#define AXL_L2C_BIT(field) ((uint32_t)AXL_L2C_REGS__##field##_bm)

#define AXL_L2C_ID_VALUE         0x41584C32u /* "AXL2" */
#define AXL_L2C_VERSION_MAJOR    1u /* release 1.0 */
#define AXL_L2C_LINE_BYTES       64u
#define AXL_L2C_MAX_PARTS        8u
#define AXL_L2C_MAX_BANKS        4u
#define AXL_L2C_PMU_COUNTERS     8u

/* MNT_CMD.OP and MNT_CMD.SCOPE (axl_mnt_op_e, axl_mnt_scope_e) */
#define AXL_L2C_MNT_OP_CLEAN        0u
#define AXL_L2C_MNT_OP_INVAL        1u
#define AXL_L2C_MNT_OP_CLEAN_INVAL  2u
#define AXL_L2C_MNT_SCOPE_RANGE     0u
#define AXL_L2C_MNT_SCOPE_SETWAY    1u
#define AXL_L2C_MNT_SCOPE_PART      2u
#define AXL_L2C_MNT_SCOPE_ALL       3u
#define AXL_L2C_MNT_SCOPE_WAYS      4u
#define AXL_L2C_MNT_SCOPE_SYNC      5u

/* ERR_STATUS.KIND (axl_err_kind_e) and ERR_STATUS.SRC (axl_err_src_e) */
#define AXL_L2C_ERR_KIND_TAG_CORR     0u
#define AXL_L2C_ERR_KIND_TAG_UNCORR   1u
#define AXL_L2C_ERR_KIND_DATA_CORR    2u
#define AXL_L2C_ERR_KIND_DATA_UNCORR  3u
#define AXL_L2C_ERR_KIND_WB_UNCORR    4u
#define AXL_L2C_ERR_KIND_MEM_WRITE    5u
#define AXL_L2C_ERR_KIND_MEM_READ     6u
#define AXL_L2C_ERR_KIND_TAG_LOST     7u
#define AXL_L2C_ERR_SRC_ACCESS        0u
#define AXL_L2C_ERR_SRC_SCRUB         1u
#define AXL_L2C_ERR_SRC_FILL          2u
#define AXL_L2C_ERR_SRC_EVICT         3u
#define AXL_L2C_ERR_SRC_MEM           4u

/* Prefetch hints (AxUSER[4:3], PORT_USERn.HINT; axl_pf_hint_e) */
#define AXL_L2C_PF_HINT_NORMAL      0u
#define AXL_L2C_PF_HINT_NONE        1u
#define AXL_L2C_PF_HINT_AGGRESSIVE  2u

/* PMUn_EVTSEL.EVENT */
#define AXL_L2C_PMU_EV_NONE        0u
#define AXL_L2C_PMU_EV_CYCLES      1u
#define AXL_L2C_PMU_EV_RD_HIT      2u
#define AXL_L2C_PMU_EV_RD_MISS     3u
#define AXL_L2C_PMU_EV_WR_HIT      4u
#define AXL_L2C_PMU_EV_WR_MISS     5u
#define AXL_L2C_PMU_EV_AMO         6u
#define AXL_L2C_PMU_EV_PARK        7u
#define AXL_L2C_PMU_EV_REPLAY      8u
#define AXL_L2C_PMU_EV_EVICT       9u
#define AXL_L2C_PMU_EV_WB          10u
#define AXL_L2C_PMU_EV_MSHR_FULL   11u
#define AXL_L2C_PMU_EV_PF_USEFUL   12u
#define AXL_L2C_PMU_EV_PF_LATE     13u
#define AXL_L2C_PMU_EV_ECC_CORR    14u
#define AXL_L2C_PMU_EV_ECC_UNCORR  15u
#define AXL_L2C_PMU_EV_PF_ISSUED   16u
#define AXL_L2C_PMU_SRC_ALL        0x3Fu /* ports 0 to 3, prefetcher, maintenance */
#define AXL_L2C_PMU_PART_ALL       0xFFu

/* IRQ_STATUS / IRQ_ENABLE */
#define AXL_L2C_IRQ_ERR_CORR    AXL_L2C_BIT(IRQ_STATUS__ERR_CORR)
#define AXL_L2C_IRQ_ERR_UNCORR  AXL_L2C_BIT(IRQ_STATUS__ERR_UNCORR)
#define AXL_L2C_IRQ_MNT_DONE    AXL_L2C_BIT(IRQ_STATUS__MNT_DONE)
#define AXL_L2C_IRQ_DRAIN_DONE  AXL_L2C_BIT(IRQ_STATUS__DRAIN_DONE)
#define AXL_L2C_IRQ_CE_THRESH   AXL_L2C_BIT(IRQ_STATUS__CE_THRESH)
#define AXL_L2C_IRQ_ERR_OVF     AXL_L2C_BIT(IRQ_STATUS__ERR_OVF)
#define AXL_L2C_IRQ_MNT_ERR     AXL_L2C_BIT(IRQ_STATUS__MNT_ERR)
#define AXL_L2C_IRQ_INJ_DONE    AXL_L2C_BIT(IRQ_STATUS__INJ_DONE)
/* Bits that drive irq_err_o and irq_maint_o */
#define AXL_L2C_IRQ_ERR_ALL \
    (AXL_L2C_IRQ_ERR_CORR | AXL_L2C_IRQ_ERR_UNCORR | AXL_L2C_IRQ_CE_THRESH | \
     AXL_L2C_IRQ_ERR_OVF | AXL_L2C_IRQ_INJ_DONE)
#define AXL_L2C_IRQ_MAINT_ALL \
    (AXL_L2C_IRQ_MNT_DONE | AXL_L2C_IRQ_DRAIN_DONE | AXL_L2C_IRQ_MNT_ERR)
#define AXL_L2C_IRQ_ALL (AXL_L2C_IRQ_ERR_ALL | AXL_L2C_IRQ_MAINT_ALL)

/* Register offsets within the 4 KiB window (registers document, "Register map"). */
#define AXL_L2C_REG_ID              0x000u
#define AXL_L2C_REG_VERSION         0x004u
#define AXL_L2C_REG_CONFIG0         0x008u
#define AXL_L2C_REG_CONFIG1         0x00Cu
#define AXL_L2C_REG_CTRL            0x010u
#define AXL_L2C_REG_SCRUB_INTERVAL  0x014u
#define AXL_L2C_REG_HASH_MASK0      0x018u
#define AXL_L2C_REG_HASH_MASK1      0x01Cu
#define AXL_L2C_REG_PORT_WEIGHT     0x020u
#define AXL_L2C_REG_SPM_WAYS        0x024u
#define AXL_L2C_REG_SPM_BASE_LO     0x028u
#define AXL_L2C_REG_SPM_BASE_HI     0x02Cu
#define AXL_L2C_REG_PF_CTRL         0x030u
#define AXL_L2C_REG_PF_DEPTH        0x034u
#define AXL_L2C_REG_WB_ATTR         0x038u
#define AXL_L2C_REG_PART_WAYS(n)    (0x040u + 4u * (uint32_t)(n))
#define AXL_L2C_REG_PORT_USER(n)    (0x060u + 4u * (uint32_t)(n))
#define AXL_L2C_REG_MNT_CMD         0x080u
#define AXL_L2C_REG_MNT_ADDR_LO     0x084u
#define AXL_L2C_REG_MNT_ADDR_HI     0x088u
#define AXL_L2C_REG_MNT_ADDR_END_LO 0x08Cu
#define AXL_L2C_REG_MNT_ADDR_END_HI 0x090u
#define AXL_L2C_REG_MNT_SETWAY      0x094u
#define AXL_L2C_REG_MNT_PART        0x098u
#define AXL_L2C_REG_MNT_STATUS      0x09Cu
#define AXL_L2C_REG_MNT_WAYS        0x0A0u
#define AXL_L2C_REG_MNT_RESULT      0x0A4u
#define AXL_L2C_REG_ERR_STATUS      0x0C0u
#define AXL_L2C_REG_ERR_ADDR_LO     0x0C4u
#define AXL_L2C_REG_ERR_ADDR_HI     0x0C8u
#define AXL_L2C_REG_ERR_MISC        0x0CCu
#define AXL_L2C_REG_ERR_LOST        0x0D0u
#define AXL_L2C_REG_ERR_CE_THRESH   0x0D4u
#define AXL_L2C_REG_ERR_CE_COUNT(n) (0x0E0u + 4u * (uint32_t)(n))
#define AXL_L2C_REG_IRQ_STATUS      0x100u
#define AXL_L2C_REG_IRQ_ENABLE      0x104u
#define AXL_L2C_REG_INJ_CTRL        0x140u
#define AXL_L2C_REG_INJ_SETWAY      0x144u
#define AXL_L2C_REG_INJ_STATUS      0x148u
#define AXL_L2C_REG_PMU_CTRL        0x200u
#define AXL_L2C_REG_PMU_OVF         0x204u
#define AXL_L2C_REG_PMU_EVTSEL(n)   (0x280u + 0x10u * (uint32_t)(n))
#define AXL_L2C_REG_PMU_CNT_LO(n)   (0x284u + 0x10u * (uint32_t)(n))
#define AXL_L2C_REG_PMU_CNT_HI(n)   (0x288u + 0x10u * (uint32_t)(n))
#define AXL_L2C_REG_PMU_OCC(n)      (0x300u + 4u * (uint32_t)(n))
#define AXL_L2C_WINDOW_BYTES        0x1000u

struct axl_l2c {
    uintptr_t base;                /* register block (4 KiB window) */
    uint32_t poll_limit;           /* register reads per wait before AXL_L2C_ETIMEOUT */
    /* Geometry read from CONFIG0 and CONFIG1 */
    uint32_t num_ports;
    uint32_t num_banks;
    uint32_t num_ways;
    uint32_t num_parts;
    uint32_t sets_per_bank;
    uint32_t cache_bytes;
    uint32_t num_mshr;
    uint32_t num_streams;
    uint32_t pf_budget;
};

/* One maintenance command; the fields the scope does not use are ignored. */
struct axl_l2c_mnt_cmd {
    uint32_t op;       /* AXL_L2C_MNT_OP_* (ignored for SYNC) */
    uint32_t scope;    /* AXL_L2C_MNT_SCOPE_* */
    uint64_t addr;     /* RANGE: first byte */
    uint64_t addr_end; /* RANGE: last byte (inclusive, line granular) */
    uint32_t bank;     /* SETWAY */
    uint32_t set;      /* SETWAY */
    uint32_t way;      /* SETWAY */
    uint32_t part;     /* PART */
    uint32_t way_mask; /* WAYS */
};

/* Prefetch control (PF_CTRL, PF_DEPTH) */
struct axl_l2c_pf_cfg {
    uint32_t part_enable;  /* partitions that train and are prefetched for */
    uint32_t streams;      /* 1 to NumStreams */
    uint32_t mshr_reserve; /* MSHRs per bank a prefetch leaves free, below NumMshr */
    uint32_t max_depth;    /* 1 to PfBudget */
    uint32_t budget;       /* 1 to PfBudget */
};

/* One error record, as read at the queue head */
struct axl_l2c_err {
    int overflow;       /* OF: records were lost after this one */
    int uncorrected;    /* UE */
    int corrected;      /* CE */
    uint32_t kind;      /* AXL_L2C_ERR_KIND_* */
    uint32_t src;       /* AXL_L2C_ERR_SRC_* */
    uint32_t bank;
    uint32_t way;
    uint32_t word;      /* 64-bit word of the line */
    uint32_t syndrome;
    uint64_t line_addr; /* byte address of the line (bits [5:0] zero) */
};

/* Error injection (INJ_CTRL, INJ_SETWAY) */
struct axl_l2c_inj {
    int tag;        /* 1: tag array, 0: data array */
    int dbl;        /* 1: two adjacent bits (uncorrectable) */
    int at_setway;  /* 1: only on a write of (set, way) */
    uint32_t bank;
    uint32_t set;
    uint32_t way;
    uint32_t word;   /* data: 64-bit word of the line */
    uint32_t bitpos; /* first codeword bit */
};

/* Called by axl_l2c_err_service for each record, oldest first. */
typedef void (*axl_l2c_err_fn)(void *ctx, const struct axl_l2c_err *rec);

/* Checks ID and VERSION, reads the geometry, clears the error counters and the interrupt
 * status and writes IRQ_ENABLE = irq_enable. Returns AXL_L2C_OK or AXL_L2C_ENODEV. */
int axl_l2c_init(struct axl_l2c *dev, uintptr_t base, uint32_t poll_limit, uint32_t irq_enable);

/* Writes PART_WAYSn = ways. The mask must be non-zero within the configuration's ways and hold
 * no scratchpad way. Does not wait for the drain. */
int axl_l2c_set_part_ways(struct axl_l2c *dev, uint32_t part, uint32_t ways);

/* Default partition and prefetch hint of subordinate port `port` (PORT_USERn): with enable
 * set, part and hint (AXL_L2C_PF_HINT_*) replace the port's AxUSER on every request; with
 * enable clear the port's AxUSER is used. Change it while the port is idle. */
int axl_l2c_set_port_user(struct axl_l2c *dev, uint32_t port, int enable, uint32_t part,
                          uint32_t hint);

/* Prefetch control and write-back attributes. */
int axl_l2c_set_pf(struct axl_l2c *dev, const struct axl_l2c_pf_cfg *cfg);
int axl_l2c_set_wb_attr(struct axl_l2c *dev, uint32_t qos, uint32_t prot);

/* Sets the scratchpad ways to spm_ways. Ways entering the scratchpad are removed from every
 * partition; after the partition drain, the SPM_WAYS write lets the hardware clean and
 * invalidate them by way mask beside live traffic. Ways leaving it are handed to partition 0
 * once the split has settled. Every partition must keep at least one way. Returns after
 * DRAIN_BUSY clears; AXL_L2C_EIO if a write-back of the drain failed (the split still
 * changed). The caller does not access the scratchpad window meanwhile. */
int axl_l2c_spm_set_ways(struct axl_l2c *dev, uint32_t spm_ways);

/* Issues one maintenance command without waiting (after QUEUE_FULL clears). */
int axl_l2c_maint_issue(struct axl_l2c *dev, const struct axl_l2c_mnt_cmd *cmd);

/* Waits until no maintenance command is held, queued or running. */
int axl_l2c_maint_wait(struct axl_l2c *dev);

/* Issues one command, waits for its completion and returns AXL_L2C_EIO if any command
 * completed with an error since the last check (MNT_RESULT.ERR, which it clears). */
int axl_l2c_maint(struct axl_l2c *dev, const struct axl_l2c_mnt_cmd *cmd);

/* Reads and clears MNT_RESULT.ERR: returns 1 with the first failing command's response and
 * completion number if a command completed with an error since the last call, else 0. */
int axl_l2c_maint_error(struct axl_l2c *dev, uint32_t *resp, uint32_t *index);

/* Error service for the error interrupt handler: clears the error bits of IRQ_STATUS first,
 * then hands every queued record to fn (may be NULL) and releases it. Returns the number of
 * records, or AXL_L2C_ETIMEOUT if the queue did not empty within the poll limit. *lost
 * (may be NULL) receives ERR_LOST, which is then cleared. */
int axl_l2c_err_service(struct axl_l2c *dev, axl_l2c_err_fn fn, void *ctx, uint32_t *lost);

/* Corrected-error counters: threshold (0 disables), and read-and-clear of bank's count. */
void axl_l2c_set_ce_threshold(struct axl_l2c *dev, uint32_t threshold);
uint32_t axl_l2c_ce_count_clear(struct axl_l2c *dev, uint32_t bank);

/* Arms one error injection and, with wait set, polls INJ_STATUS.DONE and clears it. */
int axl_l2c_inject(struct axl_l2c *dev, const struct axl_l2c_inj *inj, int wait);

/* One 32-bit load or store of the register at offset ofs (AXL_L2C_REG_*). */
uint32_t axl_l2c_reg_read(const struct axl_l2c *dev, uint32_t ofs);
void axl_l2c_reg_write(const struct axl_l2c *dev, uint32_t ofs, uint32_t val);

/* Performance monitor. */
int axl_l2c_pmu_select(struct axl_l2c *dev, uint32_t counter, uint32_t event, uint32_t src_mask,
                       uint32_t part_mask);
void axl_l2c_pmu_start(struct axl_l2c *dev, int clear);
void axl_l2c_pmu_stop(struct axl_l2c *dev);
uint64_t axl_l2c_pmu_read(struct axl_l2c *dev, uint32_t counter, int *overflow);
uint32_t axl_l2c_occupancy(struct axl_l2c *dev, uint32_t part);

#ifdef __cplusplus
}
#endif

#endif /* AXL_L2C_H */
