/*
 * Axial-L2C error handling example: an error interrupt handler on top of the driver.
 *
 * axl_l2c_example_setup() enables the error interrupts and a corrected-error threshold per
 * bank. axl_l2c_example_irq_err() is the handler of irq_err_o: it services the record queue
 * (interrupt status cleared first, then every record read and released), keeps the addresses
 * of poisoned lines for the system software, which must stop using them or rewrite them whole
 * and invalidate them, and reports banks whose corrected count reached the threshold. The
 * platform provides the base address and the reporting hooks; nothing here is tied to an OS.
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

void axl_l2c_example_report_bank(uint32_t bank, uint32_t corrected)
{
    (void)bank;
    (void)corrected;
}

static void on_record(void *ctx, const struct axl_l2c_err *rec)
{
    struct axl_l2c_example_state *st = (struct axl_l2c_example_state *)ctx;

    if (rec->corrected) {
        st->corrected++; /* corrected in place; counted per bank by the hardware */
        return;
    }
    st->uncorrected++;
    /* Data errors and refill errors leave the line poisoned (reads answer SLVERR until it is
     * invalidated); a tag error drops the way; a write-back error means memory did not take
     * the line. Each is reported with the line address of the record. */
    if (rec->kind == AXL_L2C_ERR_KIND_DATA_UNCORR || rec->kind == AXL_L2C_ERR_KIND_WB_UNCORR ||
        rec->kind == AXL_L2C_ERR_KIND_MEM_READ || rec->kind == AXL_L2C_ERR_KIND_MEM_WRITE) {
        if (st->num_poisoned < AXL_L2C_EXAMPLE_POISON_SLOTS) {
            st->poisoned[st->num_poisoned++] = rec->line_addr;
        }
        axl_l2c_example_report_poison(rec->line_addr);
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
