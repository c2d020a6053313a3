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
    uint64_t poisoned[AXL_L2C_EXAMPLE_POISON_SLOTS]; /* line addresses with uncorrected data */
    uint32_t num_poisoned;
    uint32_t corrected;
    uint32_t uncorrected;
    uint32_t lost;
    uint32_t ce_reports; /* banks that reached the threshold */
};

/* Initializes the driver at base, enables the error interrupts and the corrected-error
 * threshold. Returns AXL_L2C_OK or the driver's error. */
int axl_l2c_example_setup(uintptr_t base);

/* Handler of irq_err_o. */
void axl_l2c_example_irq_err(void);

/* What the handler has seen since reset. */
const struct axl_l2c_example_state *axl_l2c_example_state(void);

/* Platform hooks: a real system logs these and retires the memory pages behind them. */
void axl_l2c_example_report_poison(uint64_t line_addr);
void axl_l2c_example_report_bank(uint32_t bank, uint32_t corrected);

#ifdef __cplusplus
}
#endif

#endif /* AXL_L2C_ERR_EXAMPLE_H */
