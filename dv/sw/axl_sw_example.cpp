// The error-handling example of sw/ compiled into the testbench, as it is shipped.
#include "axl_l2c_err_example.c"
