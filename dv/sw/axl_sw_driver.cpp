// The driver of sw/ compiled into the testbench, with its register accesses taken by the APB
// bridge (axl_sw_io.h). The driver source is used as it is shipped.
#include "axl_sw_io.h"

#include "axl_l2c.c"
