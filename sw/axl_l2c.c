/*
 * Axial-L2C small driver. See axl_l2c.h for the interface and doc/registers.rst for the
 * register map and the sequences implemented here. Every register access goes through
 * axl_l2c_reg_read and axl_l2c_reg_write: one 32-bit access each.
 */
#include "axl_l2c.h"

#include <assert.h>
#include <stddef.h>

/* Every register access: one volatile load or store of `type` at `addr`. A platform, or the
 * testbench bridge that runs this driver in simulation, may define both macros with the same
 * meaning before it compiles this file; the access width is always the type's. */
#ifndef AXL_L2C_IO_READ
#define AXL_L2C_IO_READ(type, addr) (*(volatile type *)(addr))
#define AXL_L2C_IO_WRITE(type, addr, val) (*(volatile type *)(addr) = (type)(val))
#endif

/* The offsets of axl_l2c.h against the layout of the generated header. */
#define CHECK_OFS(ofs, member) \
    static_assert((ofs) == offsetof(axl_l2c_regs_t, member), "offset of " #member)
CHECK_OFS(AXL_L2C_REG_ID, ID);
CHECK_OFS(AXL_L2C_REG_VERSION, VERSION);
CHECK_OFS(AXL_L2C_REG_CONFIG0, CONFIG0);
CHECK_OFS(AXL_L2C_REG_CONFIG1, CONFIG1);
CHECK_OFS(AXL_L2C_REG_CTRL, CTRL);
CHECK_OFS(AXL_L2C_REG_SCRUB_INTERVAL, SCRUB_INTERVAL);
CHECK_OFS(AXL_L2C_REG_HASH_MASK0, HASH_MASK0);
CHECK_OFS(AXL_L2C_REG_HASH_MASK1, HASH_MASK1);
CHECK_OFS(AXL_L2C_REG_PORT_WEIGHT, PORT_WEIGHT);
CHECK_OFS(AXL_L2C_REG_SPM_WAYS, SPM_WAYS);
CHECK_OFS(AXL_L2C_REG_SPM_BASE_LO, SPM_BASE_LO);
CHECK_OFS(AXL_L2C_REG_SPM_BASE_HI, SPM_BASE_HI);
CHECK_OFS(AXL_L2C_REG_PF_CTRL, PF_CTRL);
CHECK_OFS(AXL_L2C_REG_PF_DEPTH, PF_DEPTH);
CHECK_OFS(AXL_L2C_REG_WB_ATTR, WB_ATTR);
CHECK_OFS(AXL_L2C_REG_PART_WAYS(0), PART_WAYS[0]);
CHECK_OFS(AXL_L2C_REG_PART_WAYS(7), PART_WAYS[7]);
CHECK_OFS(AXL_L2C_REG_PORT_USER(0), PORT_USER[0]);
CHECK_OFS(AXL_L2C_REG_PORT_USER(3), PORT_USER[3]);
CHECK_OFS(AXL_L2C_REG_MNT_CMD, MNT_CMD);
CHECK_OFS(AXL_L2C_REG_MNT_ADDR_LO, MNT_ADDR_LO);
CHECK_OFS(AXL_L2C_REG_MNT_ADDR_HI, MNT_ADDR_HI);
CHECK_OFS(AXL_L2C_REG_MNT_ADDR_END_LO, MNT_ADDR_END_LO);
CHECK_OFS(AXL_L2C_REG_MNT_ADDR_END_HI, MNT_ADDR_END_HI);
CHECK_OFS(AXL_L2C_REG_MNT_SETWAY, MNT_SETWAY);
CHECK_OFS(AXL_L2C_REG_MNT_PART, MNT_PART);
CHECK_OFS(AXL_L2C_REG_MNT_STATUS, MNT_STATUS);
CHECK_OFS(AXL_L2C_REG_MNT_WAYS, MNT_WAYS);
CHECK_OFS(AXL_L2C_REG_MNT_RESULT, MNT_RESULT);
CHECK_OFS(AXL_L2C_REG_ERR_STATUS, ERR_STATUS);
CHECK_OFS(AXL_L2C_REG_ERR_ADDR_LO, ERR_ADDR_LO);
CHECK_OFS(AXL_L2C_REG_ERR_ADDR_HI, ERR_ADDR_HI);
CHECK_OFS(AXL_L2C_REG_ERR_MISC, ERR_MISC);
CHECK_OFS(AXL_L2C_REG_ERR_LOST, ERR_LOST);
CHECK_OFS(AXL_L2C_REG_ERR_CE_THRESH, ERR_CE_THRESH);
CHECK_OFS(AXL_L2C_REG_ERR_CE_COUNT(0), ERR_CE_COUNT[0]);
CHECK_OFS(AXL_L2C_REG_ERR_CE_COUNT(3), ERR_CE_COUNT[3]);
CHECK_OFS(AXL_L2C_REG_IRQ_STATUS, IRQ_STATUS);
CHECK_OFS(AXL_L2C_REG_IRQ_ENABLE, IRQ_ENABLE);
CHECK_OFS(AXL_L2C_REG_INJ_CTRL, INJ_CTRL);
CHECK_OFS(AXL_L2C_REG_INJ_SETWAY, INJ_SETWAY);
CHECK_OFS(AXL_L2C_REG_INJ_STATUS, INJ_STATUS);
CHECK_OFS(AXL_L2C_REG_PMU_CTRL, PMU_CTRL);
CHECK_OFS(AXL_L2C_REG_PMU_OVF, PMU_OVF);
CHECK_OFS(AXL_L2C_REG_PMU_EVTSEL(0), PMU[0].EVTSEL);
CHECK_OFS(AXL_L2C_REG_PMU_CNT_LO(0), PMU[0].CNT_LO);
CHECK_OFS(AXL_L2C_REG_PMU_CNT_HI(0), PMU[0].CNT_HI);
CHECK_OFS(AXL_L2C_REG_PMU_EVTSEL(7), PMU[7].EVTSEL);
CHECK_OFS(AXL_L2C_REG_PMU_OCC(0), PMU_OCC[0]);
CHECK_OFS(AXL_L2C_REG_PMU_OCC(7), PMU_OCC[7]);
static_assert(sizeof(axl_l2c_regs_t) <= AXL_L2C_WINDOW_BYTES, "register map within the window");

uint32_t axl_l2c_reg_read(const struct axl_l2c *dev, uint32_t ofs)
{
    return AXL_L2C_IO_READ(uint32_t, dev->base + ofs);
}

void axl_l2c_reg_write(const struct axl_l2c *dev, uint32_t ofs, uint32_t val)
{
    AXL_L2C_IO_WRITE(uint32_t, dev->base + ofs, val);
}

#define RD(dev, reg) axl_l2c_reg_read((dev), AXL_L2C_REG_##reg)
#define WR(dev, reg, val) axl_l2c_reg_write((dev), AXL_L2C_REG_##reg, (uint32_t)(val))
#define RDN(dev, reg, n) axl_l2c_reg_read((dev), AXL_L2C_REG_##reg(n))
#define WRN(dev, reg, n, val) axl_l2c_reg_write((dev), AXL_L2C_REG_##reg(n), (uint32_t)(val))

static uint32_t ways_mask(const struct axl_l2c *dev)
{
    return (dev->num_ways >= 32u) ? 0xFFFFFFFFu : ((1u << dev->num_ways) - 1u);
}

/* Polls MNT_STATUS until (status & mask) == 0. */
static int wait_status_clear(const struct axl_l2c *dev, uint32_t mask)
{
    for (uint32_t i = 0; i < dev->poll_limit; i++) {
        if ((RD(dev, MNT_STATUS) & mask) == 0u) {
            return AXL_L2C_OK;
        }
    }
    return AXL_L2C_ETIMEOUT;
}

static int wait_drain(const struct axl_l2c *dev)
{
    return wait_status_clear(dev, AXL_L2C_BIT(MNT_STATUS__DRAIN_BUSY));
}

int axl_l2c_init(struct axl_l2c *dev, uintptr_t base, uint32_t poll_limit, uint32_t irq_enable)
{
    uint32_t cfg0;
    uint32_t cfg1;

    dev->base = base;
    dev->poll_limit = poll_limit;
    if (RD(dev, ID) != AXL_L2C_ID_VALUE ||
        AXL_L2C_GET(RD(dev, VERSION), VERSION__MAJOR) != AXL_L2C_VERSION_MAJOR) {
        return AXL_L2C_ENODEV;
    }
    cfg0 = RD(dev, CONFIG0);
    cfg1 = RD(dev, CONFIG1);
    dev->num_ports = AXL_L2C_GET(cfg0, CONFIG0__NUM_PORTS);
    dev->num_banks = AXL_L2C_GET(cfg0, CONFIG0__NUM_BANKS);
    dev->num_ways = AXL_L2C_GET(cfg0, CONFIG0__NUM_WAYS);
    dev->num_parts = AXL_L2C_GET(cfg0, CONFIG0__NUM_PARTS);
    dev->sets_per_bank = 1u << AXL_L2C_GET(cfg0, CONFIG0__SETS_LOG2);
    dev->cache_bytes = 1024u << AXL_L2C_GET(cfg0, CONFIG0__CACHE_KIB_LOG2);
    dev->num_mshr = AXL_L2C_GET(cfg1, CONFIG1__NUM_MSHR);
    dev->num_streams = AXL_L2C_GET(cfg1, CONFIG1__NUM_STREAMS);
    dev->pf_budget = AXL_L2C_GET(cfg1, CONFIG1__PF_BUDGET);

    WR(dev, IRQ_STATUS, AXL_L2C_IRQ_ALL);
    WR(dev, ERR_LOST, 0u);
    for (uint32_t b = 0; b < AXL_L2C_MAX_BANKS; b++) {
        WRN(dev, ERR_CE_COUNT, b, 0u);
    }
    WR(dev, IRQ_ENABLE, irq_enable & AXL_L2C_IRQ_ALL);
    return AXL_L2C_OK;
}

int axl_l2c_set_part_ways(struct axl_l2c *dev, uint32_t part, uint32_t ways)
{
    /* SPM_WAYS reads the split as written, including ways still being drained. */
    uint32_t spm = RD(dev, SPM_WAYS);

    ways &= ways_mask(dev);
    if (part >= dev->num_parts || ways == 0u || (ways & spm) != 0u) {
        return AXL_L2C_EINVAL;
    }
    WRN(dev, PART_WAYS, part, ways);
    return AXL_L2C_OK;
}

int axl_l2c_set_port_user(struct axl_l2c *dev, uint32_t port, int enable, uint32_t part,
                          uint32_t hint)
{
    if (port >= dev->num_ports || part >= dev->num_parts || hint > AXL_L2C_PF_HINT_AGGRESSIVE) {
        return AXL_L2C_EINVAL;
    }
    WRN(dev, PORT_USER, port,
        AXL_L2C_PUT(part, PORT_USER_R__PART) | AXL_L2C_PUT(hint, PORT_USER_R__HINT) |
            (enable ? AXL_L2C_BIT(PORT_USER_R__EN) : 0u));
    return AXL_L2C_OK;
}

int axl_l2c_set_pf(struct axl_l2c *dev, const struct axl_l2c_pf_cfg *cfg)
{
    if (cfg->streams == 0u || cfg->streams > dev->num_streams ||
        cfg->mshr_reserve >= dev->num_mshr || cfg->max_depth == 0u ||
        cfg->max_depth > dev->pf_budget || cfg->budget == 0u || cfg->budget > dev->pf_budget) {
        return AXL_L2C_EINVAL;
    }
    WR(dev, PF_CTRL,
       AXL_L2C_PUT(cfg->part_enable, PF_CTRL__PART_ENABLE) |
           AXL_L2C_PUT(cfg->streams, PF_CTRL__STREAMS) |
           AXL_L2C_PUT(cfg->mshr_reserve, PF_CTRL__MSHR_RESERVE));
    WR(dev, PF_DEPTH,
       AXL_L2C_PUT(cfg->max_depth, PF_DEPTH__MAX_DEPTH) |
           AXL_L2C_PUT(cfg->budget, PF_DEPTH__BUDGET));
    return AXL_L2C_OK;
}

int axl_l2c_set_wb_attr(struct axl_l2c *dev, uint32_t qos, uint32_t prot)
{
    if (qos > 15u || prot > 7u) {
        return AXL_L2C_EINVAL;
    }
    WR(dev, WB_ATTR, AXL_L2C_PUT(qos, WB_ATTR__QOS) | AXL_L2C_PUT(prot, WB_ATTR__PROT));
    return AXL_L2C_OK;
}

int axl_l2c_maint_issue(struct axl_l2c *dev, const struct axl_l2c_mnt_cmd *cmd)
{
    uint32_t op = cmd->op;
    int rc;

    if (op > AXL_L2C_MNT_OP_CLEAN_INVAL || cmd->scope > AXL_L2C_MNT_SCOPE_SYNC) {
        return AXL_L2C_EINVAL;
    }
    switch (cmd->scope) {
    case AXL_L2C_MNT_SCOPE_RANGE:
        if ((cmd->addr_end / AXL_L2C_LINE_BYTES) < (cmd->addr / AXL_L2C_LINE_BYTES) ||
            (cmd->addr_end >> 40) != 0u) {
            return AXL_L2C_EINVAL;
        }
        WR(dev, MNT_ADDR_LO, (uint32_t)cmd->addr & AXL_L2C_BIT(MNT_ADDR_LO__ADDR));
        WR(dev, MNT_ADDR_HI, (uint32_t)(cmd->addr >> 32) & AXL_L2C_BIT(MNT_ADDR_HI__ADDR));
        WR(dev, MNT_ADDR_END_LO, (uint32_t)cmd->addr_end & AXL_L2C_BIT(MNT_ADDR_END_LO__ADDR));
        WR(dev, MNT_ADDR_END_HI,
           (uint32_t)(cmd->addr_end >> 32) & AXL_L2C_BIT(MNT_ADDR_END_HI__ADDR));
        break;
    case AXL_L2C_MNT_SCOPE_SETWAY:
        if (cmd->bank >= dev->num_banks || cmd->set >= dev->sets_per_bank ||
            cmd->way >= dev->num_ways) {
            return AXL_L2C_EINVAL;
        }
        WR(dev, MNT_SETWAY,
           AXL_L2C_PUT(cmd->way, MNT_SETWAY__WAY) | AXL_L2C_PUT(cmd->bank, MNT_SETWAY__BANK) |
               AXL_L2C_PUT(cmd->set, MNT_SETWAY__SET));
        break;
    case AXL_L2C_MNT_SCOPE_PART:
        if (cmd->part >= dev->num_parts) {
            return AXL_L2C_EINVAL;
        }
        WR(dev, MNT_PART, cmd->part);
        break;
    case AXL_L2C_MNT_SCOPE_WAYS:
        if ((cmd->way_mask & ways_mask(dev)) == 0u) {
            return AXL_L2C_EINVAL;
        }
        WR(dev, MNT_WAYS, cmd->way_mask & ways_mask(dev));
        break;
    case AXL_L2C_MNT_SCOPE_SYNC:
        op = 0u; /* ignored by the hardware */
        break;
    default:
        break;
    }
    /* A GO while a command still waits in the register block answers PSLVERR. */
    rc = wait_status_clear(dev, AXL_L2C_BIT(MNT_STATUS__QUEUE_FULL));
    if (rc != AXL_L2C_OK) {
        return rc;
    }
    WR(dev, MNT_CMD,
       AXL_L2C_BIT(MNT_CMD__GO) | AXL_L2C_PUT(op, MNT_CMD__OP) |
           AXL_L2C_PUT(cmd->scope, MNT_CMD__SCOPE));
    return AXL_L2C_OK;
}

int axl_l2c_maint_wait(struct axl_l2c *dev)
{
    return wait_status_clear(dev, AXL_L2C_BIT(MNT_STATUS__QUEUE_FULL) |
                                      AXL_L2C_BIT(MNT_STATUS__BUSY));
}

int axl_l2c_maint_error(struct axl_l2c *dev, uint32_t *resp, uint32_t *index)
{
    uint32_t res = RD(dev, MNT_RESULT);

    if ((res & AXL_L2C_BIT(MNT_RESULT__ERR)) == 0u) {
        return 0;
    }
    if (resp != NULL) {
        *resp = AXL_L2C_GET(res, MNT_RESULT__ERR_RESP);
    }
    if (index != NULL) {
        *index = AXL_L2C_GET(res, MNT_RESULT__ERR_INDEX);
    }
    WR(dev, MNT_RESULT, AXL_L2C_BIT(MNT_RESULT__ERR));
    return 1;
}

int axl_l2c_maint(struct axl_l2c *dev, const struct axl_l2c_mnt_cmd *cmd)
{
    int rc = axl_l2c_maint_issue(dev, cmd);

    if (rc == AXL_L2C_OK) {
        rc = axl_l2c_maint_wait(dev);
    }
    if (rc == AXL_L2C_OK && axl_l2c_maint_error(dev, NULL, NULL)) {
        rc = AXL_L2C_EIO;
    }
    return rc;
}

int axl_l2c_spm_set_ways(struct axl_l2c *dev, uint32_t spm_ways)
{
    uint32_t all = ways_mask(dev);
    uint32_t old_spm = RD(dev, SPM_WAYS);
    uint32_t enter;
    uint32_t leave;
    uint32_t part_ways[AXL_L2C_MAX_PARTS];
    int failed;
    int rc;

    if ((spm_ways & ~all) != 0u || spm_ways == all) {
        return AXL_L2C_EINVAL;
    }
    enter = spm_ways & ~old_spm;
    leave = old_spm & ~spm_ways;
    for (uint32_t p = 0; p < dev->num_parts; p++) {
        part_ways[p] = RDN(dev, PART_WAYS, p);
        if ((part_ways[p] & ~enter) == 0u) {
            return AXL_L2C_EINVAL; /* the partition would lose its last way */
        }
    }
    /* SPM_WAYS may change only with no drain pending. */
    if (wait_drain(dev) != AXL_L2C_OK) {
        return AXL_L2C_EBUSY;
    }
    if (enter != 0u) {
        /* No partition allocates into the ways any more, and the misses that chose a victim
         * in them under the old masks have completed before the hardware walks them. */
        for (uint32_t p = 0; p < dev->num_parts; p++) {
            if ((part_ways[p] & enter) != 0u) {
                WRN(dev, PART_WAYS, p, part_ways[p] & ~enter);
            }
        }
        rc = wait_drain(dev);
        if (rc != AXL_L2C_OK) {
            return rc;
        }
    }
    /* The drain command takes the holding register; clear a stale error first so that one
     * raised by this drain can be told apart. */
    (void)axl_l2c_maint_error(dev, NULL, NULL);
    rc = wait_status_clear(dev, AXL_L2C_BIT(MNT_STATUS__QUEUE_FULL));
    if (rc != AXL_L2C_OK) {
        return rc;
    }
    WR(dev, SPM_WAYS, spm_ways);
    rc = wait_drain(dev);
    if (rc != AXL_L2C_OK) {
        return rc;
    }
    /* Other commands completing meanwhile may also have failed; the caller that needs to tell
     * them apart issues none during the split change. */
    failed = axl_l2c_maint_error(dev, NULL, NULL);
    if (leave != 0u) {
        /* Ways returned to the cache join partition 0; their tags are invalid. */
        WRN(dev, PART_WAYS, 0, RDN(dev, PART_WAYS, 0) | leave);
    }
    return failed ? AXL_L2C_EIO : AXL_L2C_OK;
}

int axl_l2c_err_service(struct axl_l2c *dev, axl_l2c_err_fn fn, void *ctx, uint32_t *lost)
{
    int count = 0;

    /* Clear the error interrupt bits before reading the queue: a record that arrives after
     * this write raises its bit again. Releasing first and clearing afterwards would lose the
     * interrupt of a record that arrives between the two writes. */
    WR(dev, IRQ_STATUS, RD(dev, IRQ_STATUS) & AXL_L2C_IRQ_ERR_ALL);
    for (uint32_t i = 0; i < dev->poll_limit; i++) {
        uint32_t st = RD(dev, ERR_STATUS);
        struct axl_l2c_err rec;
        uint32_t misc;

        if ((st & AXL_L2C_BIT(ERR_STATUS__V)) == 0u) {
            if (lost != NULL) {
                *lost = RD(dev, ERR_LOST);
            }
            WR(dev, ERR_LOST, 0u);
            return count;
        }
        /* The head record is stable until it is released. */
        misc = RD(dev, ERR_MISC);
        rec.overflow = (st & AXL_L2C_BIT(ERR_STATUS__OF)) != 0u;
        rec.uncorrected = (st & AXL_L2C_BIT(ERR_STATUS__UE)) != 0u;
        rec.corrected = (st & AXL_L2C_BIT(ERR_STATUS__CE)) != 0u;
        rec.kind = AXL_L2C_GET(st, ERR_STATUS__KIND);
        rec.src = AXL_L2C_GET(st, ERR_STATUS__SRC);
        rec.syndrome = AXL_L2C_GET(misc, ERR_MISC__SYNDROME);
        rec.word = AXL_L2C_GET(misc, ERR_MISC__WORD);
        rec.way = AXL_L2C_GET(misc, ERR_MISC__WAY);
        rec.bank = AXL_L2C_GET(misc, ERR_MISC__BANK);
        rec.line_addr = ((uint64_t)(RD(dev, ERR_ADDR_HI) & AXL_L2C_BIT(ERR_ADDR_HI__ADDR)) << 32) |
                        (RD(dev, ERR_ADDR_LO) & AXL_L2C_BIT(ERR_ADDR_LO__ADDR));
        if (fn != NULL) {
            fn(ctx, &rec);
        }
        WR(dev, ERR_STATUS, AXL_L2C_BIT(ERR_STATUS__V));
        count++;
    }
    return AXL_L2C_ETIMEOUT;
}

void axl_l2c_set_ce_threshold(struct axl_l2c *dev, uint32_t threshold)
{
    WR(dev, ERR_CE_THRESH, AXL_L2C_PUT(threshold, ERR_CE_THRESH__THRESH));
}

uint32_t axl_l2c_ce_count_clear(struct axl_l2c *dev, uint32_t bank)
{
    uint32_t n;

    if (bank >= dev->num_banks) {
        return 0u;
    }
    /* Records counted between the read and the clear are not reported. */
    n = RDN(dev, ERR_CE_COUNT, bank);
    WRN(dev, ERR_CE_COUNT, bank, 0u);
    return n;
}

int axl_l2c_inject(struct axl_l2c *dev, const struct axl_l2c_inj *inj, int wait)
{
    uint32_t last = inj->dbl ? 70u : 71u;

    if (inj->bank >= dev->num_banks || inj->bitpos > last || inj->word > 7u ||
        (inj->at_setway && (inj->set >= dev->sets_per_bank || inj->way >= dev->num_ways))) {
        return AXL_L2C_EINVAL;
    }
    if ((RD(dev, INJ_STATUS) & AXL_L2C_BIT(INJ_STATUS__PENDING)) != 0u) {
        return AXL_L2C_EBUSY;
    }
    WR(dev, INJ_STATUS, AXL_L2C_BIT(INJ_STATUS__DONE));
    if (inj->at_setway) {
        WR(dev, INJ_SETWAY,
           AXL_L2C_PUT(inj->way, INJ_SETWAY__WAY) | AXL_L2C_PUT(inj->set, INJ_SETWAY__SET));
    }
    WR(dev, INJ_CTRL,
       AXL_L2C_BIT(INJ_CTRL__ARM) | AXL_L2C_PUT(inj->tag ? 1u : 0u, INJ_CTRL__TAG) |
           AXL_L2C_PUT(inj->dbl ? 1u : 0u, INJ_CTRL__DBL) |
           AXL_L2C_PUT(inj->at_setway ? 1u : 0u, INJ_CTRL__AT_SETWAY) |
           AXL_L2C_PUT(inj->bank, INJ_CTRL__BANK) | AXL_L2C_PUT(inj->word, INJ_CTRL__WORD) |
           AXL_L2C_PUT(inj->bitpos, INJ_CTRL__BITPOS));
    if (!wait) {
        return AXL_L2C_OK;
    }
    for (uint32_t i = 0; i < dev->poll_limit; i++) {
        if ((RD(dev, INJ_STATUS) & AXL_L2C_BIT(INJ_STATUS__DONE)) != 0u) {
            WR(dev, INJ_STATUS, AXL_L2C_BIT(INJ_STATUS__DONE));
            return AXL_L2C_OK;
        }
    }
    return AXL_L2C_ETIMEOUT;
}

int axl_l2c_pmu_select(struct axl_l2c *dev, uint32_t counter, uint32_t event, uint32_t src_mask,
                       uint32_t part_mask)
{
    if (counter >= AXL_L2C_PMU_COUNTERS || event > AXL_L2C_PMU_EV_PF_ISSUED) {
        return AXL_L2C_EINVAL;
    }
    WRN(dev, PMU_EVTSEL, counter,
       AXL_L2C_PUT(event, PMU_COUNTER_RF__EVTSEL__EVENT) |
           AXL_L2C_PUT(src_mask, PMU_COUNTER_RF__EVTSEL__SRC_MASK) |
           AXL_L2C_PUT(part_mask, PMU_COUNTER_RF__EVTSEL__PART_MASK));
    return AXL_L2C_OK;
}

void axl_l2c_pmu_start(struct axl_l2c *dev, int clear)
{
    WR(dev, PMU_CTRL,
       AXL_L2C_BIT(PMU_CTRL__ENABLE) | (clear ? AXL_L2C_BIT(PMU_CTRL__RESET) : 0u));
}

void axl_l2c_pmu_stop(struct axl_l2c *dev)
{
    WR(dev, PMU_CTRL, 0u);
}

uint64_t axl_l2c_pmu_read(struct axl_l2c *dev, uint32_t counter, int *overflow)
{
    uint32_t lo;
    uint32_t hi;

    if (counter >= AXL_L2C_PMU_COUNTERS) {
        return 0u;
    }
    /* The LO read latches the high bits of the same value for the HI read that follows. */
    lo = RDN(dev, PMU_CNT_LO, counter);
    hi = RDN(dev, PMU_CNT_HI, counter) & AXL_L2C_BIT(PMU_COUNTER_RF__CNT_HI__COUNT);
    if (overflow != NULL) {
        *overflow = (RD(dev, PMU_OVF) & (1u << counter)) != 0u;
    }
    return ((uint64_t)hi << 32) | lo;
}

uint32_t axl_l2c_occupancy(struct axl_l2c *dev, uint32_t part)
{
    if (part >= dev->num_parts) {
        return 0u;
    }
    return AXL_L2C_GET(RDN(dev, PMU_OCC, part), PMU_OCC_R__LINES);
}
