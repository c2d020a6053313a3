/*
 * Axial-L2C error handling example: an error interrupt handler on top of the driver.
 *
 * axl_l2c_example_setup() enables the error interrupts and a corrected-error threshold per
 * bank. axl_l2c_example_irq_err() is the handler of irq_err_o: it services the record queue
 * (interrupt status cleared first, then every record read and released) and hands each
 * uncorrected record to the system software by kind, as the register document's "Error
 * handling" describes: lines with poisoned words in the cache (kept, for software to
 * invalidate or rewrite whole), lines whose copy in memory is poisoned or may be missing, and
 * sets and ways whose line, possibly dirty, may be lost. It also reports banks whose corrected
 * count reached the threshold. The platform provides the base address and the reporting hooks;
 * nothing here is tied to an OS.
 */
#include "axl_l2c_err_example.h"

#include <stddef.h>

#define EXAMPLE_CE_THRESHOLD 32u

static struct axl_l2c example_dev;
static struct axl_l2c_example_state example;

void axl_l2c_example_report_poison(uint64_t line_addr)
{
    (void)line_addr;
}

void axl_l2c_example_report_memory(uint64_t line_addr, uint32_t kind)
{
    (void)line_addr;
    (void)kind;
}

void axl_l2c_example_report_lost(uint32_t bank, uint32_t set, uint32_t way)
{
    (void)bank;
    (void)set;
    (void)way;
}

void axl_l2c_example_report_bank(uint32_t bank, uint32_t corrected)
{
    (void)bank;
    (void)corrected;
}

/* Keeps a poisoned line once: every access that reads a poisoned word reports it again. */
static void keep_poisoned(struct axl_l2c_example_state *st, uint64_t line_addr)
{
    for (uint32_t i = 0; i < st->num_poisoned; i++) {
        if (st->poisoned[i] == line_addr) {
            return;
        }
    }
    if (st->num_poisoned < AXL_L2C_EXAMPLE_POISON_SLOTS) {
        st->poisoned[st->num_poisoned++] = line_addr;
    }
    axl_l2c_example_report_poison(line_addr);
}

static void on_record(void *ctx, const struct axl_l2c_err *rec)
{
    struct axl_l2c_example_state *st = (struct axl_l2c_example_state *)ctx;

    if (rec->corrected) {
        st->corrected++; /* corrected in place; counted per bank by the hardware */
        return;
    }
    st->uncorrected++;
    switch (rec->kind) {
    case AXL_L2C_ERR_KIND_DATA_UNCORR:
    case AXL_L2C_ERR_KIND_MEM_READ:
        /* The words are poisoned (reads answer SLVERR) until the line is invalidated or
         * replaced by a full-line write. */
        keep_poisoned(st, rec->line_addr);
        break;
    case AXL_L2C_ERR_KIND_WB_UNCORR:
        st->wb_poisoned++;
        axl_l2c_example_report_memory(rec->line_addr, rec->kind);
        break;
    case AXL_L2C_ERR_KIND_MEM_WRITE:
        st->wb_failed++;
        axl_l2c_example_report_memory(rec->line_addr, rec->kind);
        break;
    case AXL_L2C_ERR_KIND_TAG_LOST:
        /* No address: the record's line field holds the set index in its low bits. The bank
         * reports the set and way at every lookup of the set until the way is written again. */
        st->tag_lost++;
        axl_l2c_example_report_lost(
            rec->bank, (uint32_t)(rec->line_addr >> 6) & (example_dev.sets_per_bank - 1u),
            rec->way);
        break;
    default:
        break; /* kind 1 is not produced */
    }
}

int axl_l2c_example_setup(uintptr_t base)
{
    int rc = axl_l2c_init(&example_dev, base, 100000u,
                          AXL_L2C_IRQ_ERR_UNCORR | AXL_L2C_IRQ_CE_THRESH | AXL_L2C_IRQ_ERR_OVF);

    if (rc != AXL_L2C_OK) {
        return rc;
    }
    axl_l2c_set_ce_threshold(&example_dev, EXAMPLE_CE_THRESHOLD);
    return AXL_L2C_OK;
}

void axl_l2c_example_irq_err(void)
{
    uint32_t status = axl_l2c_reg_read(&example_dev, AXL_L2C_REG_IRQ_STATUS);
    uint32_t lost = 0u;

    if (axl_l2c_err_service(&example_dev, on_record, &example, &lost) < 0) {
        return; /* the queue kept filling: the next interrupt continues */
    }
    example.lost += lost;
    if ((status & AXL_L2C_IRQ_CE_THRESH) != 0u) {
        /* Clearing a bank's count re-arms its threshold. */
        for (uint32_t b = 0; b < example_dev.num_banks; b++) {
            uint32_t n = axl_l2c_ce_count_clear(&example_dev, b);

            if (n >= EXAMPLE_CE_THRESHOLD) {
                example.ce_reports++;
                axl_l2c_example_report_bank(b, n);
            }
        }
    }
}

const struct axl_l2c_example_state *axl_l2c_example_state(void)
{
    return &example;
}
