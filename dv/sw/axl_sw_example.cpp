// The error-handling example of sw/ compiled into the testbench, as it is shipped. Its
// reporting hooks are declared weak here, before the example's own (empty) definitions, so that
// the bridge's definitions (axl_sw_bridge.cpp), which log each call for the test, are the ones
// linked; a weak function is not inlined into its callers, so every call of the example reaches
// them. The example's logic is unchanged.
#include "axl_l2c_err_example.h"

extern "C" {
__attribute__((weak)) void axl_l2c_example_report_poison(uint64_t line_addr);
__attribute__((weak)) void axl_l2c_example_report_memory(uint64_t line_addr, uint32_t kind);
__attribute__((weak)) void axl_l2c_example_report_lost(uint32_t bank, uint32_t set, uint32_t way);
}

#include "axl_l2c_err_example.c"
