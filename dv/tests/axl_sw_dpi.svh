// DPI-C imports of the driver bridge (dv/sw/axl_sw_bridge.cpp): a step of C code on the
// driver's API is started, then resumed access by access until it returns.
// axl_sw_start: 0, or -1 for an unknown step.
import "DPI-C" function int axl_sw_start(
  input string  name,
  input longint a0,
  input longint a1,
  input longint a2,
  input longint a3
);
// axl_sw_next: completes the pending access with rdata and runs the step to its next register
// access (1, with the access's window offset, width in bytes, write data and direction) or to
// its end (0).
import "DPI-C" function int axl_sw_next(
  input  int rdata,
  output int addr,
  output int bytes,
  output int wdata,
  output bit write
);
import "DPI-C" function int axl_sw_rc();
import "DPI-C" function longint axl_sw_result(input int idx);
