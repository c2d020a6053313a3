/*
 * Register access of the driver in the testbench: the driver's AXL_L2C_IO_READ and
 * AXL_L2C_IO_WRITE, defined before sw/axl_l2c.c is compiled, hand each access with its width
 * (the size of its C type) and its address to the APB bridge (axl_sw_bridge.cpp), which runs
 * it on the register port. The width is passed on unchanged, so that a driver that makes byte
 * accesses makes them on the APB too.
 */
#ifndef AXL_SW_IO_H
#define AXL_SW_IO_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

uint32_t axl_sw_io_read(uintptr_t addr, size_t bytes);
void axl_sw_io_write(uintptr_t addr, size_t bytes, uint32_t val);

#ifdef __cplusplus
}
#endif

#define AXL_L2C_IO_READ(type, addr) ((type)axl_sw_io_read((uintptr_t)(addr), sizeof(type)))
#define AXL_L2C_IO_WRITE(type, addr, val) \
    axl_sw_io_write((uintptr_t)(addr), sizeof(type), (uint32_t)(type)(val))

#endif /* AXL_SW_IO_H */
