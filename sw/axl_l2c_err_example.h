/*
 * Axial-L2C error handling example (axl_l2c_err_example.c): set-up, the handler of irq_err_o
 * and the state it keeps for the system software.
 */
#ifndef AXL_L2C_ERR_EXAMPLE_H
#define AXL_L2C_ERR_EXAMPLE_H

#include <stdint.h>

#include "axl_l2c.h"

#ifdef __cplusplus
extern "C" {
#endif

#define AXL_L2C_EXAMPLE_POISON_SLOTS 16u

struct axl_l2c_example_state {
    /* Line addresses with poisoned words in the cache (kinds 3 and 6), each kept once: reads of
     * those words answer SLVERR until software invalidates the line or writes it whole. */
    uint64_t poisoned[AXL_L2C_EXAMPLE_POISON_SLOTS];
    uint32_t num_poisoned;
    uint32_t corrected;
    uint32_t uncorrected;
    uint32_t lost;        /* records the queue lost (ERR_LOST) */
    uint32_t wb_poisoned; /* kind 4: lines written back to memory with poisoned words */
    uint32_t wb_failed;   /* kind 5: write-backs memory answered with an error */
    uint32_t tag_lost;    /* kind 7: records of a set and way whose line may be lost */
    uint32_t ce_reports;  /* banks that reached the threshold */
};

/* Initializes the driver at base, enables the error interrupts and the corrected-error
 * threshold. Returns AXL_L2C_OK or the driver's error. */
int axl_l2c_example_setup(uintptr_t base);

/* Handler of irq_err_o. */
void axl_l2c_example_irq_err(void);

/* What the handler has seen since reset. */
const struct axl_l2c_example_state *axl_l2c_example_state(void);

/* Platform hooks: a real system logs these and acts on the memory pages behind them. */
/* Kinds 3 and 6: words of the line are poisoned in the cache; repair by invalidation of the
 * line or a full-line write. */
void axl_l2c_example_report_poison(uint64_t line_addr);
/* Kind 4: the line was written back (evicted or cleaned) with poisoned words; a memory that
 * stores poison returns them poisoned at a later refill, one that does not loses the mark.
 * Kind 5: memory answered a write-back of the line with an error and may not hold its data. */
void axl_l2c_example_report_memory(uint64_t line_addr, uint32_t kind);
/* Kind 7: a line of this set and way, possibly dirty, may be lost, unmarked: reads of it answer
 * OKAY with memory's data, older than the lost line's if it was dirty. Its address is not
 * known. */
void axl_l2c_example_report_lost(uint32_t bank, uint32_t set, uint32_t way);
void axl_l2c_example_report_bank(uint32_t bank, uint32_t corrected);

#ifdef __cplusplus
}
#endif

#endif /* AXL_L2C_ERR_EXAMPLE_H */
