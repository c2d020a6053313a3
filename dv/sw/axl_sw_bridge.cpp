// DPI-C bridge that runs the driver and the error-handling example of sw/ inside the top-level
// testbench (test sw_driver, dv/tests/axl_test_sw_driver.svh).
//
// A step is a short C program on the driver's API (the table at the end). The test starts one
// with axl_sw_start and then calls axl_sw_next until it returns 0. The step runs as a
// coroutine on a stack of its own: each register access of the driver (axl_sw_io_read and
// axl_sw_io_write, through the driver's AXL_L2C_IO_* macros) suspends it and returns the
// access from axl_sw_next to the test, which performs it on the APB with the testbench's APB
// driver and passes the read data back with the next axl_sw_next call. Verilator does not allow
// timing controls in exported tasks, so the simulated time passes in the test's task, between
// two calls; the C side never waits. When the step returns, axl_sw_rc gives its return value
// and axl_sw_result its results. Expected values are not decided here: the test compares the
// results with the configuration and the register document.
#include <svdpi.h>
#include <ucontext.h>

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <vector>

#include "axl_l2c.h"
#include "axl_l2c_err_example.h"
#include "axl_sw_io.h"

namespace {

constexpr size_t kStackBytes = 256 * 1024;
constexpr int kNumArgs = 4;
constexpr int kNumResults = 16;
constexpr uint32_t kPollLimit = 200000;  // register reads per driver wait

using StepFn = int (*)(const int64_t *arg, int64_t *res);

struct Access {
    uintptr_t addr;
    size_t bytes;
    uint32_t wdata;
    bool write;
    uint32_t rdata;
};

ucontext_t sv_ctx;
ucontext_t step_ctx;
std::vector<char> step_stack(kStackBytes);
bool step_active = false;
bool access_pending = false;
Access access;
StepFn step_fn = nullptr;
int64_t step_arg[kNumArgs];
int64_t step_res[kNumResults];
int step_rc = 0;
struct axl_l2c dev;
uintptr_t dev_base = 0;

// Calls of the example's reporting hooks, by hook (poison, memory, lost), in call order.
struct HookCall {
    int64_t v[3];
};
std::vector<HookCall> hook_log[4];

void step_entry()
{
    step_rc = step_fn(step_arg, step_res);
    step_active = false;
    // Returning resumes sv_ctx (uc_link).
}

// Suspends the step until the test has performed the access.
void suspend()
{
    access_pending = true;
    swapcontext(&step_ctx, &sv_ctx);
}

// ------------------------------------------------------------------------------------------
// Steps
// ------------------------------------------------------------------------------------------
int st_init(const int64_t *a, int64_t *r)
{
    dev_base = (uintptr_t)a[0];
    int rc = axl_l2c_init(&dev, dev_base, kPollLimit, (uint32_t)a[1]);
    r[0] = dev.num_ports;
    r[1] = dev.num_banks;
    r[2] = dev.num_ways;
    r[3] = dev.num_parts;
    r[4] = dev.sets_per_bank;
    r[5] = dev.cache_bytes;
    r[6] = dev.num_mshr;
    r[7] = dev.num_streams;
    r[8] = dev.pf_budget;
    return rc;
}

int st_part_ways(const int64_t *a, int64_t *)
{
    return axl_l2c_set_part_ways(&dev, (uint32_t)a[0], (uint32_t)a[1]);
}

int st_spm_set_ways(const int64_t *a, int64_t *)
{
    return axl_l2c_spm_set_ways(&dev, (uint32_t)a[0]);
}

int maint_one(struct axl_l2c_mnt_cmd *cmd)
{
    return axl_l2c_maint(&dev, cmd);
}

// arg: op, first byte, last byte
int st_maint_range(const int64_t *a, int64_t *)
{
    struct axl_l2c_mnt_cmd c = {};
    c.op = (uint32_t)a[0];
    c.scope = AXL_L2C_MNT_SCOPE_RANGE;
    c.addr = (uint64_t)a[1];
    c.addr_end = (uint64_t)a[2];
    return maint_one(&c);
}

// arg: op, bank, set; every way of the set, issued back to back (the command queue), then one
// wait for all of them.
int st_maint_setway(const int64_t *a, int64_t *)
{
    struct axl_l2c_mnt_cmd c = {};
    int rc;
    c.op = (uint32_t)a[0];
    c.scope = AXL_L2C_MNT_SCOPE_SETWAY;
    c.bank = (uint32_t)a[1];
    c.set = (uint32_t)a[2];
    for (uint32_t w = 0; w < dev.num_ways; w++) {
        c.way = w;
        rc = axl_l2c_maint_issue(&dev, &c);
        if (rc != AXL_L2C_OK) {
            return rc;
        }
    }
    rc = axl_l2c_maint_wait(&dev);
    if (rc == AXL_L2C_OK && axl_l2c_maint_error(&dev, nullptr, nullptr)) {
        rc = AXL_L2C_EIO;
    }
    return rc;
}

// arg: op, partition
int st_maint_part(const int64_t *a, int64_t *)
{
    struct axl_l2c_mnt_cmd c = {};
    c.op = (uint32_t)a[0];
    c.scope = AXL_L2C_MNT_SCOPE_PART;
    c.part = (uint32_t)a[1];
    return maint_one(&c);
}

// arg: op, way mask
int st_maint_ways(const int64_t *a, int64_t *)
{
    struct axl_l2c_mnt_cmd c = {};
    c.op = (uint32_t)a[0];
    c.scope = AXL_L2C_MNT_SCOPE_WAYS;
    c.way_mask = (uint32_t)a[1];
    return maint_one(&c);
}

// arg: op
int st_maint_all(const int64_t *a, int64_t *)
{
    struct axl_l2c_mnt_cmd c = {};
    c.op = (uint32_t)a[0];
    c.scope = AXL_L2C_MNT_SCOPE_ALL;
    return maint_one(&c);
}

int st_maint_sync(const int64_t *, int64_t *)
{
    struct axl_l2c_mnt_cmd c = {};
    c.scope = AXL_L2C_MNT_SCOPE_SYNC;
    return maint_one(&c);
}

// arg: base
int st_err_setup(const int64_t *a, int64_t *)
{
    return axl_l2c_example_setup((uintptr_t)a[0]);
}

// arg: bank, word, first bit, two bits; armed for the bank's next data-array write, no wait
int st_inject(const int64_t *a, int64_t *)
{
    struct axl_l2c_inj inj = {};
    inj.bank = (uint32_t)a[0];
    inj.word = (uint32_t)a[1];
    inj.bitpos = (uint32_t)a[2];
    inj.dbl = a[3] != 0;
    return axl_l2c_inject(&dev, &inj, 0);
}

// arg: bank, set, way, {BITPOS[22:16], WORD[10:8], DBL[1], TAG[0]}; armed for the next write of
// that set and way of the data (TAG = 0) or tag array, no wait
int st_inject_at(const int64_t *a, int64_t *)
{
    struct axl_l2c_inj inj = {};
    uint32_t f = (uint32_t)a[3];
    inj.bank = (uint32_t)a[0];
    inj.set = (uint32_t)a[1];
    inj.way = (uint32_t)a[2];
    inj.at_setway = 1;
    inj.tag = (f & 1u) != 0u;
    inj.dbl = (f & 2u) != 0u;
    inj.word = (f >> 8) & 7u;
    inj.bitpos = (f >> 16) & 0x7Fu;
    return axl_l2c_inject(&dev, &inj, 0);
}

// What the example has recorded (its state): counts, and the poisoned lines from index
// `first` (eight of them).
void example_state(uint32_t first, int64_t *r)
{
    const struct axl_l2c_example_state *st = axl_l2c_example_state();
    r[0] = st->corrected;
    r[1] = st->uncorrected;
    r[2] = st->lost;
    r[3] = st->num_poisoned;
    for (uint32_t i = 0; i < 8u && first + i < st->num_poisoned; i++) {
        r[4 + i] = (int64_t)st->poisoned[first + i];
    }
    r[12] = st->wb_poisoned;
    r[13] = st->wb_failed;
    r[14] = st->tag_lost;
    r[15] = st->ce_reports;
}

// The example's interrupt handler, then what it has recorded.
int st_irq_err(const int64_t *, int64_t *r)
{
    axl_l2c_example_irq_err();
    example_state(0u, r);
    return AXL_L2C_OK;
}

// arg: first poisoned line to return
int st_example_state(const int64_t *a, int64_t *r)
{
    example_state((uint32_t)a[0], r);
    return AXL_L2C_OK;
}

// arg: log (0 poison, 1 memory, 2 lost), first entry. r[0]: calls logged since reset; then
// from entry `first`: poison, r[1 + i] the line address; memory, r[1 + 2i] the line address and
// r[2 + 2i] the kind; lost, r[1 + 3i] the bank, r[2 + 3i] the set, r[3 + 3i] the way.
int st_hook_log(const int64_t *a, int64_t *r)
{
    const std::vector<HookCall> &log = hook_log[a[0] & 3];
    const uint32_t per = a[0] == 0 ? 1u : (a[0] == 1 ? 2u : 3u);
    r[0] = (int64_t)log.size();
    for (size_t i = (size_t)a[1], k = 0; i < log.size() && 1u + per * (k + 1) <= kNumResults;
         i++, k++) {
        for (uint32_t j = 0; j < per; j++) {
            r[1 + per * k + j] = log[i].v[j];
        }
    }
    return AXL_L2C_OK;
}

// arg: event of counter 0, 1, 2, 3 (every source and partition); clears and starts
int st_pmu_start(const int64_t *a, int64_t *)
{
    for (uint32_t c = 0; c < 4u; c++) {
        int rc = axl_l2c_pmu_select(&dev, c, (uint32_t)a[c], AXL_L2C_PMU_SRC_ALL,
                                    AXL_L2C_PMU_PART_ALL);
        if (rc != AXL_L2C_OK) {
            return rc;
        }
    }
    axl_l2c_pmu_start(&dev, 1);
    return AXL_L2C_OK;
}

// Stops the counters and reads counters 0 to 3 and the occupancy of partitions 0 to 7.
int st_pmu_read(const int64_t *, int64_t *r)
{
    int ovf = 0;
    axl_l2c_pmu_stop(&dev);
    r[4] = 0;
    for (uint32_t c = 0; c < 4u; c++) {
        r[c] = (int64_t)axl_l2c_pmu_read(&dev, c, &ovf);
        r[4] |= (int64_t)ovf << c;
    }
    for (uint32_t p = 0; p < 8u; p++) {
        r[8 + p] = axl_l2c_occupancy(&dev, p);
    }
    return AXL_L2C_OK;
}

// arg: port, enable, partition, hint
int st_port_user(const int64_t *a, int64_t *)
{
    return axl_l2c_set_port_user(&dev, (uint32_t)a[0], a[1] != 0, (uint32_t)a[2], (uint32_t)a[3]);
}

// arg: offset; one register read through the driver's access function
int st_reg_read(const int64_t *a, int64_t *r)
{
    r[0] = axl_l2c_reg_read(&dev, (uint32_t)a[0]);
    return AXL_L2C_OK;
}

struct Step {
    const char *name;
    StepFn fn;
};

const Step steps[] = {
    {"init", st_init},
    {"part_ways", st_part_ways},
    {"spm_set_ways", st_spm_set_ways},
    {"maint_range", st_maint_range},
    {"maint_setway", st_maint_setway},
    {"maint_part", st_maint_part},
    {"maint_ways", st_maint_ways},
    {"maint_all", st_maint_all},
    {"maint_sync", st_maint_sync},
    {"err_setup", st_err_setup},
    {"inject", st_inject},
    {"inject_at", st_inject_at},
    {"irq_err", st_irq_err},
    {"example_state", st_example_state},
    {"hook_log", st_hook_log},
    {"pmu_start", st_pmu_start},
    {"pmu_read", st_pmu_read},
    {"reg_read", st_reg_read},
    {"port_user", st_port_user},
};

}  // namespace

// ------------------------------------------------------------------------------------------
// The platform's reporting hooks of the example (sw/axl_l2c_err_example.h): each call is logged
// for the test (step hook_log); the example's own definitions are weak (axl_sw_example.cpp).
// ------------------------------------------------------------------------------------------
extern "C" void axl_l2c_example_report_poison(uint64_t line_addr)
{
    hook_log[0].push_back(HookCall{{(int64_t)line_addr, 0, 0}});
}

extern "C" void axl_l2c_example_report_memory(uint64_t line_addr, uint32_t kind)
{
    hook_log[1].push_back(HookCall{{(int64_t)line_addr, (int64_t)kind, 0}});
}

extern "C" void axl_l2c_example_report_lost(uint32_t bank, uint32_t set, uint32_t way)
{
    hook_log[2].push_back(HookCall{{(int64_t)bank, (int64_t)set, (int64_t)way}});
}

// ------------------------------------------------------------------------------------------
// The driver's register accesses (axl_sw_io.h)
// ------------------------------------------------------------------------------------------
extern "C" uint32_t axl_sw_io_read(uintptr_t addr, size_t bytes)
{
    access = Access{addr, bytes, 0u, false, 0u};
    suspend();
    return access.rdata;
}

extern "C" void axl_sw_io_write(uintptr_t addr, size_t bytes, uint32_t val)
{
    access = Access{addr, bytes, val, true, 0u};
    suspend();
}

// ------------------------------------------------------------------------------------------
// DPI imports of the test (dv/tests/axl_sw_dpi.svh)
// ------------------------------------------------------------------------------------------
// Starts step `name` with its arguments; returns 0, or -1 for an unknown step or one still
// running.
extern "C" int axl_sw_start(const char *name, int64_t a0, int64_t a1, int64_t a2, int64_t a3)
{
    if (step_active) {
        return -1;
    }
    step_fn = nullptr;
    for (const Step &s : steps) {
        if (std::strcmp(s.name, name) == 0) {
            step_fn = s.fn;
        }
    }
    if (step_fn == nullptr) {
        return -1;
    }
    step_arg[0] = a0;
    step_arg[1] = a1;
    step_arg[2] = a2;
    step_arg[3] = a3;
    std::memset(step_res, 0, sizeof(step_res));
    step_rc = 0;
    getcontext(&step_ctx);
    step_ctx.uc_stack.ss_sp = step_stack.data();
    step_ctx.uc_stack.ss_size = step_stack.size();
    step_ctx.uc_link = &sv_ctx;
    makecontext(&step_ctx, step_entry, 0);
    step_active = true;
    access_pending = false;
    return 0;
}

// Completes the pending access with `rdata` (reads) and runs the step to its next access:
// returns 1 with that access in the outputs, or 0 when the step has returned.
extern "C" int axl_sw_next(int rdata, int *addr, int *bytes, int *wdata, svBit *write)
{
    if (!step_active) {
        return 0;
    }
    if (access_pending) {
        access.rdata = (uint32_t)rdata;
        access_pending = false;
    }
    swapcontext(&sv_ctx, &step_ctx);
    if (!step_active || !access_pending) {
        step_active = false;
        return 0;
    }
    *addr = (int)(uint32_t)(access.addr - dev_base);
    *bytes = (int)access.bytes;
    *wdata = (int)access.wdata;
    *write = access.write ? 1 : 0;
    return 1;
}

extern "C" int axl_sw_rc()
{
    return step_rc;
}

extern "C" int64_t axl_sw_result(int idx)
{
    return (idx >= 0 && idx < kNumResults) ? step_res[idx] : 0;
}
