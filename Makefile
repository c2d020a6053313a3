# Axial-L2C build targets. Run from the repository root.
#   make ci                                       everything CI runs, side by side (.ci/run)
#   make BUILD=build/me test                      outputs under another folder
# Outputs go to $(BUILD)/; nothing is written elsewhere.

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
JOBS ?= $(shell nproc)
# Parallel by default so that `make test` builds the configurations side by side; every
# independent check runs to its end, so one run reports every failure. A make started under
# another make's job server (a step of make ci, a mutant copy's build, the coverage reruns)
# takes its jobs from that server: JOBS sets the job count of the outermost make only.
MAKEFLAGS += --output-sync=target --keep-going --no-builtin-rules
ifeq ($(findstring --jobserver-auth,$(MAKEFLAGS)),)
MAKEFLAGS += --jobs=$(JOBS)
endif

include cfg.mk

TOP := axl_l2c
TOP_SRC := rtl/top/axl_l2c.sv
DESIGN_F := rtl/axl.f
TB_TOP := axl_tb_top
TB_SRC := dv/tb/axl_tb_top.sv
TB_F := dv/tb/tb.f
UNIT_LIST := dv/unit/unit_tests.list
KNOWN_FAILURES := dv/tests/known_failures.list
TEST_TIMEOUT ?= 900

VERILATOR := verilator
SLANG := slang
YOSYS := yosys
VFORMAT := verible-verilog-format
VSYNTAX := verible-verilog-syntax
VLINT := verible-verilog-lint

# Every source and file list; any change rebuilds what reads them.
ALL_SRCS := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)
FMT_SRCS := $(sort $(shell find rtl dv syn/wrap -name '*.sv' -o -name '*.svh' 2>/dev/null))
HAVE_TOP := $(wildcard $(TOP_SRC))
HAVE_TB := $(wildcard $(TB_SRC))

# Verilator's C++ compiles go through ccache when it is installed (.ci/run installs it); the
# cache lives under the build folder unless CCACHE_DIR is set, and paths below the repository
# are hashed relative to it, so that copies of the sources (mutants) share the cache.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Files of a unit on its own: package, include path, common cells, then the unit's own list.
UNIT_BASE := +incdir+rtl/include rtl/pkg/axl_pkg.sv
unit_files = $(if $(filter $(DESIGN_F),$(1)),-f $(1),$(UNIT_BASE) -f rtl/common/common.f \
    $(if $(filter rtl/common/common.f,$(1)),,-f $(1)))

# Parameter overrides of a configuration, in each tool's syntax.
vl_params = $(addprefix -G,$(CFG_$(1)))
sl_params = $(foreach p,$(CFG_$(1)),-G $(p))

# Fails loudly when a tool is missing from PATH.
need = command -v $(1) >/dev/null || { echo "ERROR: $(1) not found on PATH" >&2; exit 1; }

# ------------------------------------------------------------------------------------------
# Units linted and elaborated as their own top: module:filelist pairs. Every common cell is
# listed by its file name; a module of another unit is added as one more pair, with
# LINT_PARAMS_<module> for parameters it needs.
# ------------------------------------------------------------------------------------------
COMMON_CELLS := $(sort $(basename $(notdir $(wildcard rtl/common/axl_*.sv))))
LINT_UNITS := $(foreach m,$(COMMON_CELLS),$(m):rtl/common/common.f)
# Units of the design with their default (Gateway) configuration; the top-level lint and
# elaboration cover every configuration.
LINT_UNITS += axl_port_fe:rtl/fe/fe.f axl_xbar:rtl/xbar/xbar.f axl_bank:rtl/bank/bank.f \
    axl_pf:rtl/pf/pf.f axl_maint:rtl/maint/maint.f axl_mem_mgr:rtl/mem/mem.f \
    axl_regs:rtl/regs/regs.f axl_lpf:rtl/lpf/lpf.f
# The design units linted as their own top (make help).
LINT_DESIGN_UNITS = $(filter-out $(COMMON_CELLS),$(foreach u,$(LINT_UNITS),$(call unit_mod,$(u))))
# The clock gate is a black box in Yosys elaboration: there is nothing to elaborate.
ELAB_EXCLUDE := axl_clk_gate
ELAB_UNITS := $(filter-out $(addsuffix :%,$(ELAB_EXCLUDE)),$(LINT_UNITS))

unit_mod = $(word 1,$(subst :, ,$(1)))
unit_list = $(word 2,$(subst :, ,$(1)))
list_of = $(call unit_list,$(filter $(1):%,$(LINT_UNITS)))

# ------------------------------------------------------------------------------------------
.PHONY: help lint test elab formal test-bugs coverage mutants mutants-draw synth synth-units clean \
    ci \
    tools design lint-sw lint-format lint-units lint-top elab-units elab-top cov-runs FORCE
help:
	@echo "Targets:"
	@echo "  lint   Verilator -Wall and slang -Weverything on each configuration of $(TOP)"
	@echo "         ($(CONFIGS)); each as its own top, every common cell of rtl/common and,"
	@echo "         with Gateway parameters, $(wordlist 1,4,$(LINT_DESIGN_UNITS))"
	@echo "         $(wordlist 5,99,$(LINT_DESIGN_UNITS)) (their submodules inside"
	@echo "         them); Verible format and syntax check of the SystemVerilog; the C of sw/,"
	@echo "         the generated register files and the signal table of doc/integration.rst"
	@echo "  test   unit tests and top-level tests of every configuration ($(CONFIGS)) and of"
	@echo "         the test-only ones ($(TEST_CONFIGS); built by test only, not by lint or elab)"
	@echo "  elab   Yosys read_slang elaboration and structural checks, slang fault checks"
	@echo "  formal SymbiYosys proofs of the common cells (dv/formal), their deliberate faults,"
	@echo "         path checks and the random simulation of the same properties as SVA"
	@echo "  test-bugs  deliberate test bugs of dv/mutants/test_bugs.tsv, each on a copy of the RTL"
	@echo "  coverage  line, branch and covergroup coverage of the runs of make test (the"
	@echo "         test builds carry coverage; stale runs are run again); fails below 90% line"
	@echo "         or branch per unit on gateway and controller, on a cover point never hit"
	@echo "         that doc/known_issues.rst does not list (doc/coverage.rst)"
	@echo "  mutants  one-line RTL faults of dv/mutants/mutants.tsv, each on a copy of rtl/"
	@echo "         with its test (doc/test_plan.rst); mutants-draw draws the table's lines"
	@echo "  ci     every step above (lint test elab coverage formal mutants test-bugs) side by"
	@echo "         side under one job server, each step's output and time printed as it ends"
	@echo "  synth  ASAP7 synthesis and OpenSTA of the whole top level, Controller then Gateway,"
	@echo "         hierarchy kept for a per-unit table (syn/top/, outside CI; SYNTH_TOPS, NUM_CORES)"
	@echo "  synth-units  ASAP7 synthesis and OpenSTA of each Gateway unit (syn/, outside CI;"
	@echo "         SYNTH_UNITS, SYNTH_JOBS, NUM_CORES)"
	@echo "  macros ASAP7 SRAM macros of each configuration, counted in its elaborated design"
	@echo "  tools  check the tools and their versions, say what is missing and where to get it"
	@echo "  pnr    ASAP7 layout of each Controller unit that fits (syn/pnr/, outside CI;"
	@echo "         PNR_UNITS, NUM_CORES); pnr-table prints the layout table"
	@echo "  gatesim  the synthesized Controller netlist: gatesim-test (one top-level test in"
	@echo "         Verilator), gatesim-xreset (Icarus, every control output known after reset"
	@echo "         from X), gatesim-xreset-bug (that check on a copy with one flop unreset;"
	@echo "         passes only when the check fails), outside CI"
	@echo "  clean  remove $(BUILD)/"
	@echo "Variables: BUILD=$(BUILD) JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) (seconds per run)"
	@echo "Top-level tests: dv/tests/tests_<cfg>.list; unit tests: $(UNIT_LIST);"
	@echo "known failures: $(KNOWN_FAILURES)"

clean:
	rm -rf $(BUILD)

# Every tool with its version (lint/tools.sh); prints what is missing or of another version and
# where to get it, and fails on a required one.
tools:
	@mkdir -p $(BUILD)
	@lint/tools.sh > $(BUILD)/tools.log 2>&1 || { cat $(BUILD)/tools.log; exit 1; }
	@grep -v '^ok' $(BUILD)/tools.log || true

# The top level and the testbench top must exist: every check of the design needs them, and a
# target that ran without them would pass on nothing.
design:
	@test -n "$(HAVE_TOP)" || { echo "ERROR: $(TOP_SRC) missing: no design to check" >&2; exit 1; }
	@test -n "$(HAVE_TB)" || { echo "ERROR: $(TB_SRC) missing: no testbench" >&2; exit 1; }

# ------------------------------------------------------------------------------------------
# lint
# ------------------------------------------------------------------------------------------
VL_LINT := $(VERILATOR) --lint-only -Wall lint/verilator.vlt
SL_LINT := $(SLANG) -f lint/slang.f

lint: design lint-format lint-units lint-top lint-sw
	@echo "lint: passed"

# The register header and driver in sw/ compile warning-free as C11; each header also on its own.
SW_SRCS := $(wildcard sw/*.c)
SW_HDRS := $(wildcard sw/*.h)
SW_CFLAGS := -std=c11 -Wall -Wextra -Werror -pedantic
lint-sw: $(patsubst sw/%.c,$(BUILD)/sw/%.o,$(SW_SRCS)) $(patsubst sw/%.h,$(BUILD)/sw/%.h.ok,$(SW_HDRS)) \
    $(BUILD)/sw/access.ok
	@test -n "$(SW_SRCS)" || { echo "ERROR: no C source in sw/" >&2; exit 1; }

# Every register access of sw/ is one aligned 32-bit load or store on RV32 and Cortex-M0
# (clang-14 IR and assembly; lint/sw_access.sh).
$(BUILD)/sw/access.ok: $(SW_SRCS) $(SW_HDRS) lint/sw_access.sh
	@mkdir -p $(@D)
	@lint/sw_access.sh $(BUILD)/sw/access $(SW_SRCS) > $(BUILD)/sw/access.log 2>&1 \
	    || { cat $(BUILD)/sw/access.log; echo "ERROR: register access width check failed" >&2; \
	         exit 1; }
	@grep -c 'volatile accesses' $(BUILD)/sw/access.log | sed 's/^/sw access: files x targets checked: /'
	@touch $@

$(BUILD)/sw/%.o: sw/%.c $(SW_HDRS)
	@mkdir -p $(@D)
	@echo "compile $<"
	@gcc $(SW_CFLAGS) -c $< -o $@

$(BUILD)/sw/%.h.ok: sw/%.h
	@mkdir -p $(@D)
	@gcc $(SW_CFLAGS) -fsyntax-only -x c $<
	@touch $@

lint-format: tools
	@test -n "$(FMT_SRCS)" || { echo "ERROR: no SystemVerilog sources found" >&2; exit 1; }
	@mkdir -p $(BUILD)/lint
	@echo "verible syntax and format check on $(words $(FMT_SRCS)) files"
	@$(VSYNTAX) $(FMT_SRCS) > $(BUILD)/lint/verible-syntax.log 2>&1 \
	    || { cat $(BUILD)/lint/verible-syntax.log; exit 1; }
	@$(VFORMAT) --column_limit=100 --indentation_spaces=2 --wrap_spaces=4 \
	    --failsafe_success=false --verify --inplace $(FMT_SRCS) \
	    > $(BUILD)/lint/verible-format.log 2>&1 \
	    || { cat $(BUILD)/lint/verible-format.log; \
	         echo "ERROR: files above need verible-verilog-format --inplace" >&2; exit 1; }
	@$(VLINT) --ruleset=none --rules=line-length=length:100 $(FMT_SRCS) \
	    > $(BUILD)/lint/verible-lint.log 2>&1 || { cat $(BUILD)/lint/verible-lint.log; exit 1; }
	@# Verible's line-length rule skips lines that hold only a comment (// or /* */): every line
	@# of every kind is counted here, in bytes (the sources are ASCII).
	@LC_ALL=C awk 'length > 100 { printf "%s:%d: %d columns\n", FILENAME, FNR, length; n++ } \
	    END { exit n > 0 }' $(FMT_SRCS) > $(BUILD)/lint/line-length.log 2>&1 \
	    || { cat $(BUILD)/lint/line-length.log; \
	         echo "ERROR: lines above over 100 columns" >&2; exit 1; }

# One stamp per unit and tool, so that the units lint in parallel.
LINT_UNIT_STAMPS := $(foreach u,$(LINT_UNITS),$(BUILD)/lint/unit/$(call unit_mod,$(u)).ok)
lint-units: $(LINT_UNIT_STAMPS)
	@test -n "$(LINT_UNITS)$(HAVE_TOP)" \
	    || { echo "ERROR: nothing to lint: no common cell and no $(TOP_SRC)" >&2; exit 1; }

$(BUILD)/lint/unit/%.ok: $(ALL_SRCS) $(wildcard lint/*) | tools
	@mkdir -p $(@D)
	@echo "lint unit $*"
	@rc=0; \
	$(VL_LINT) lint/verilator_unit.vlt $(call unit_files,$(call list_of,$*)) --top-module $* \
	    $(addprefix -G,$(LINT_PARAMS_$*)) > $(@D)/$*.verilator.log 2>&1 \
	    || { cat $(@D)/$*.verilator.log; echo "ERROR: Verilator lint of $* failed" >&2; rc=1; }; \
	$(SL_LINT) -f lint/slang_unit.f $(call unit_files,$(call list_of,$*)) --top $* \
	    $(foreach p,$(LINT_PARAMS_$*),-G $(p)) > $(@D)/$*.slang.log 2>&1 \
	    || { cat $(@D)/$*.slang.log; echo "ERROR: slang lint of $* failed" >&2; rc=1; }; \
	[ $$rc -eq 0 ] && touch $@

lint-top: design $(foreach c,$(CONFIGS),$(BUILD)/lint/$(c)/$(TOP).ok)

$(BUILD)/lint/%/$(TOP).ok: $(ALL_SRCS) cfg.mk $(wildcard lint/*) | tools
	@mkdir -p $(@D)
	@echo "lint $(TOP) configuration $*"
	@rc=0; \
	$(VL_LINT) -f $(DESIGN_F) --top-module $(TOP) $(call vl_params,$*) \
	    > $(@D)/verilator.log 2>&1 \
	    || { cat $(@D)/verilator.log; echo "ERROR: Verilator lint of $* failed" >&2; rc=1; }; \
	$(SL_LINT) -f $(DESIGN_F) --top $(TOP) $(call sl_params,$*) > $(@D)/slang.log 2>&1 \
	    || { cat $(@D)/slang.log; echo "ERROR: slang lint of $* failed" >&2; rc=1; }; \
	[ $$rc -eq 0 ] && touch $@

# ------------------------------------------------------------------------------------------
# elab
# ------------------------------------------------------------------------------------------
# $(1): log folder, $(2): top, $(3): files, $(4): read_slang parameters, $(5): slang ones,
# $(6): Yosys' own defines and files, read before $(3).
define elab_cmds
	@mkdir -p $(1)
	@$(YOSYS) -q -l $(1)/yosys.log -p 'read_slang -D SYNTHESIS $(6) $(3) --top $(2) $(4); \
	    hierarchy -check -top $(2); script syn/elab.ys' > /dev/null 2>&1 \
	    || { tail -n 30 $(1)/yosys.log; echo "ERROR: Yosys elaboration of $(1) failed" >&2; \
	         exit 1; }
	@$(SLANG) -D SYNTHESIS -f lint/slang_elab.f $(3) --top $(2) $(5) > $(1)/slang.log 2>&1 \
	    || { cat $(1)/slang.log; echo "ERROR: slang checks of $(1) failed" >&2; exit 1; }
	@touch $(1)/ok
endef

elab: design elab-units elab-top
	@echo "elab: passed"

elab-units: $(foreach u,$(ELAB_UNITS),$(BUILD)/elab/unit/$(call unit_mod,$(u))/ok)
	@test -n "$(ELAB_UNITS)$(HAVE_TOP)" \
	    || { echo "ERROR: nothing to elaborate: no common cell and no $(TOP_SRC)" >&2; exit 1; }

$(BUILD)/elab/unit/%/ok: $(ALL_SRCS) syn/elab.ys lint/slang_elab.f | tools
	@echo "elab unit $*"
	$(call elab_cmds,$(@D),$*,$(call unit_files,$(call list_of,$*)),\
	    $(foreach p,$(LINT_PARAMS_$*),-G $(p)),$(foreach p,$(LINT_PARAMS_$*),-G $(p)))

elab-top: design $(foreach c,$(CONFIGS),$(BUILD)/elab/$(c)/ok)

# The top level's Yosys run reads the design as the layout flow does (AXL_ASAP7, the wrappers of
# rtl/common/asap7 first, as make macros): a RAM over the wrappers' flop limit is a tiling of the
# platform's macros, black boxes here; a smaller one stays the wrapper's flop array (clock-gated
# register groups); a clock gate is the flow's cell OPENROAD_CLKGATE, a black box here. Read with
# every RAM as a flop array instead, Gateway (1 MiB of data) took Yosys past 14.8 GB of memory
# and was killed by the kernel (doc/test_plan.rst, "CI time"). What this leaves to other runs:
# the flop arrays of the RAMs over the limit, which elab-units elaborates in each RAM wrapper at
# its default shape and the slang checks of the top level (no AXL_ASAP7) read at every shape.
ELAB_TOP_ICG = $(BUILD)/elab/icg_stub.sv
ELAB_TOP_YOSYS = -D AXL_ASAP7 $(ELAB_TOP_ICG) -f rtl/common/asap7/asap7.f

$(ELAB_TOP_ICG): | tools
	@mkdir -p $(@D)
	@printf '%s\n' '(* blackbox *)' 'module OPENROAD_CLKGATE (' '    input  CK,' '    input  E,' \
	    '    output GCK' ');' 'endmodule' > $@

$(BUILD)/elab/%/ok: $(ALL_SRCS) cfg.mk syn/elab.ys lint/slang_elab.f $(ELAB_TOP_ICG) | tools
	@echo "elab $(TOP) configuration $*"
	$(call elab_cmds,$(@D),$(TOP),-f $(DESIGN_F),$(call sl_params,$*),$(call sl_params,$*),\
	    $(ELAB_TOP_YOSYS))

# ------------------------------------------------------------------------------------------
# test
# ------------------------------------------------------------------------------------------
# Simulation builds: assertions on, X given random values, warnings kept in the build log; a
# failed parameter check ($fatal at elaboration, USERFATAL) still stops the build.
# A build has two steps. Verilator writes the C++ (VL_GEN_JOBS threads); then Verilator's own
# makefile compiles it as a sub-make of this make, so that the compiles of every build share the
# jobs of make -j with the test runs. Each build prints its time (Verilator and C++ apart).
# Verilator concatenates its small files into VL_OUTPUT_GROUPS compiles (--output-groups; its
# large files, the design's splits, stay compiles of their own): every compile loads the
# precompiled header (145 MB for Controller), about 1.8 CPU seconds each, so that one compile
# per file (--output-groups 0, 405 on Controller) spent more CPU on loading it than on code
# (doc/test_plan.rst, "CI time").
VL_OUTPUT_GROUPS ?= 16
VL_SIM := $(VERILATOR) --cc --exe --main --timing --assert -Wall -Wno-fatal \
    -Werror-USERFATAL --x-assign unique --x-initial unique --output-groups $(VL_OUTPUT_GROUPS)
VL_GEN_JOBS ?= 2
# The test builds carry line, branch and covergroup coverage, and every run writes its data
# beside its log (<run>.dat), so that one run of each test serves make test and make coverage
# (doc/coverage.rst). COVERAGE=0 builds without it (the mutant copies); make coverage then fails.
COVERAGE ?= 1
VL_COV := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage/coverage.vlt)
COV_PLUSARG = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(1))
# More Verilator options for the top-level builds.
VL_EXTRA ?=
# C++ optimization of the unit-test builds (variables of Verilator's makefile). The unit
# benches are short runs of large generated C++ (the register bench holds three instances): at
# -Os two of its files took over 18 CPU minutes each to compile, at -O0 a few; the run time of
# a unit test is small at any level. OPT_SLOW stays empty (gcc's default, -O0): with the same
# flags for the model and the one-time code, the two precompiled-header compiles are one
# command to the compiler cache, which then keeps one header for both, and every later build
# of a copy misses on the other's files.
VL_UNIT_OPT ?= OPT_FAST=-O0 OPT_GLOBAL=-O0
# More Verilator options of one unit bench: VL_UNIT_EXTRA_<tb>. The register bench's env tasks
# reach the env's own signals, so Verilator inlines them at every call: with gate-level wire
# elimination on, Verilator took 232 CPU s, nearly all in that pass (V3Gate); with -fno-gate
# 21 CPU s, for the same size of C++, and seeds 1 to 3 passed (doc/test_plan.rst, "CI time").
VL_UNIT_EXTRA_tb_axl_regs ?= -fno-gate
# C++ optimization of the top-level builds: -O1 for the model (Verilator's default is -Os),
# none for the code that runs once; the mutant and test-bug copies build at -O0, since each
# compiles once and runs one test. Measured on the Controller testbench (doc/test_plan.rst, "CI
# time"): the C++ step took 305 s at -O1 against 936 s at -Os, and random, perf_miss_bw, smoke
# and perf_prefetch ran no slower.
VL_TB_OPT ?= OPT_FAST=-O1

# Recipe of a build: $(1) object folder, $(2) top module, $(3) sources and options, $(4) make
# variables of the C++ step, $(5) name in the messages. The binary is removed on a failure.
define vl_build
	@mkdir -p $(1)
	@echo "build $(strip $(5))"
	@t0=$$$$SECONDS; \
	$(VL_SIM) $(VL_COV) -j $(VL_GEN_JOBS) -Mdir $(1) $(3) --top-module $(2) > $(1)/build.log 2>&1 \
	    && t1=$$$$SECONDS \
	    && $$(MAKE) --no-print-directory -C $(1) -f V$(2).mk $(4) V$(2) >> $(1)/build.log 2>&1 \
	    && echo "build $(strip $(5)): $$$$((SECONDS - t0)) s (Verilator $$$$((t1 - t0)) s, C++" \
	        "$$$$((SECONDS - t1)) s)" \
	    || { rm -f $(1)/V$(2); \
	         echo "build of $(strip $(5)) failed after $$$$((SECONDS - t0)) s: $(1)/build.log"; }
endef

# Lists: "name seed" per line, '#' starts a comment. Runs are named <cfg>/<name>.<seed>.
read_list = $(shell sed -e 's/\#.*//' $(1) 2>/dev/null | awk 'NF >= 2 {print $$1 "." $$2}')

# Unit tests: dv/unit/<unit>/<tb>.sv, named <unit>/<tb> in the list, built once per tb.
UNIT_RUNS := $(call read_list,$(UNIT_LIST))
UNIT_TBS := $(sort $(foreach r,$(UNIT_RUNS),$(basename $(r))))
unit_obj = $(BUILD)/test/unit/obj/$(notdir $(1))
unit_bin = $(call unit_obj,$(1))/V$(notdir $(1))
# Unit folder of <unit>/<tb>, and the sources of its bench.
unit_of = $(patsubst %/,%,$(dir $(1)))
unit_srcs = $(call unit_files,$(if $(filter common,$(call unit_of,$(1))),rtl/common/common.f,\
    rtl/$(call unit_of,$(1))/$(call unit_of,$(1)).f)) dv/unit/$(1).sv

define unit_build_rule
$(call unit_bin,$(1)): $(ALL_SRCS)
$(call vl_build,$(call unit_obj,$(1)),$(notdir $(1)),$(call unit_srcs,$(1)) \
    $(VL_UNIT_EXTRA_$(notdir $(1))),$(VL_UNIT_OPT),unit test $(1))
endef
$(foreach t,$(UNIT_TBS),$(eval $(call unit_build_rule,$(t))))

define unit_run_rule
$(BUILD)/test/unit/$(notdir $(basename $(1)))$(suffix $(1)).res: FORCE \
    $(call unit_bin,$(basename $(1)))
	@TEST_TIMEOUT=$(TEST_TIMEOUT) dv/scripts/run_test.sh $(call unit_bin,$(basename $(1))) \
	    $$(basename $$@).log $$@ $(patsubst .%,%,$(suffix $(1))) \
	    $$(call COV_PLUSARG,$$(basename $$@).dat)
endef
$(foreach r,$(UNIT_RUNS),$(eval $(call unit_run_rule,$(r))))
UNIT_IDS := $(foreach r,$(UNIT_RUNS),unit/$(notdir $(r)))

# Top-level tests: one build of $(TB_TOP) per configuration, shared by its tests; the test is
# chosen at run time with +test=NAME.
TB_FILES := $(if $(wildcard $(TB_F)),-f $(TB_F),$(TB_SRC))
tb_obj = $(BUILD)/test/$(1)/obj
tb_bin = $(call tb_obj,$(1))/V$(TB_TOP)
# The shipped configurations and the test-only ones (cfg.mk) each get a testbench build.
TB_CONFIGS := $(CONFIGS) $(TEST_CONFIGS)

# The driver of sw/ runs in the testbench through the DPI-C bridge of dv/sw (test sw_driver).
TB_SW_SRCS := $(wildcard dv/sw/*.cpp)
TB_SW_ARGS := $(TB_SW_SRCS) -CFLAGS -I$(CURDIR)/sw -CFLAGS -I$(CURDIR)/dv/sw
define tb_rules
TB_RUNS_$(1) := $(call read_list,dv/tests/tests_$(1).list)
$(call tb_bin,$(1)): $(ALL_SRCS) cfg.mk $(wildcard sw/* dv/sw/*)
$(call vl_build,$(call tb_obj,$(1)),$(TB_TOP),$(VL_EXTRA) -f $(DESIGN_F) $(TB_FILES) \
    $(TB_SW_ARGS) $(call vl_params,$(1)),$(VL_TB_OPT),$(TB_TOP) configuration $(1))
endef
$(foreach c,$(TB_CONFIGS),$(eval $(call tb_rules,$(c))))

define tb_run_rule
$(BUILD)/test/$(1)/$(2).res: FORCE $(call tb_bin,$(1))
	@TEST_TIMEOUT=$(TEST_TIMEOUT) dv/scripts/run_test.sh $(call tb_bin,$(1)) \
	    $$(basename $$@).log $$@ $(patsubst .%,%,$(suffix $(2))) +test=$(basename $(2)) \
	    $$(call COV_PLUSARG,$$(basename $$@).dat)
endef
$(foreach c,$(TB_CONFIGS),$(foreach r,$(TB_RUNS_$(c)),$(eval $(call tb_run_rule,$(c),$(r)))))
TB_IDS := $(foreach c,$(TB_CONFIGS),$(addprefix $(c)/,$(TB_RUNS_$(c))))

# Parameter checks: every legal configuration of the case list elaborates and every illegal one
# fails with the message of its check.
CFG_CASES := dv/tests/cases/cfg_checks.list
$(BUILD)/test/elab/cfg_checks.res: FORCE | tools
	@echo "elaboration checks of $(CFG_CASES)"
	@dv/scripts/cfg_check.sh $(CFG_CASES) $(BUILD)/test/elab/cfg_checks $@
CFG_IDS := elab/cfg_checks

# The top-level builds take longest (Gateway first): they are listed first so that they start
# first under make -j.
test: design $(foreach i,$(TB_IDS) $(CFG_IDS) $(UNIT_IDS),$(BUILD)/test/$(i).res)
	@for c in $(TB_CONFIGS); do \
	    grep -qE '^[[:space:]]*[^#[:space:]]' dv/tests/tests_$$c.list 2>/dev/null \
	    || { echo "ERROR: dv/tests/tests_$$c.list lists no test" >&2; exit 1; }; done
	@dv/scripts/summarize.sh $(BUILD)/test $(KNOWN_FAILURES) $(CFG_IDS) $(UNIT_IDS) $(TB_IDS)

FORCE:

# ------------------------------------------------------------------------------------------
# formal
# ------------------------------------------------------------------------------------------
FORMAL_JOBS ?= 2
formal: design
	@BUILD=$(BUILD) FORMAL_JOBS=$(FORMAL_JOBS) dv/scripts/formal.sh

# ------------------------------------------------------------------------------------------
# test-bugs: each deliberate test bug of the table applied to a copy of the RTL, with its test
# ------------------------------------------------------------------------------------------
# Rows side by side: half of JOBS (each row's build compiles with two jobs).
TEST_BUG_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
test-bugs: design
	@JOBS=$(TEST_BUG_JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) dv/scripts/test_bugs.sh $(BUILD)/test_bugs

# ------------------------------------------------------------------------------------------
# coverage: the runs of make test are the coverage runs (the test builds carry coverage and
# every run writes <run>.dat). Every build is brought up to date, every run older than its
# binary (or without a result) is run again, and dv/scripts/coverage.sh merges and reports:
# per unit, per configuration; fails below 90% line or branch of a unit on the shipped
# configurations and on a cover point never hit that doc/known_issues.rst does not list.
# ------------------------------------------------------------------------------------------
COV_GATED ?= gateway controller
TB_BINS := $(foreach c,$(TB_CONFIGS),$(call tb_bin,$(c)))
UNIT_BINS := $(foreach t,$(UNIT_TBS),$(call unit_bin,$(t)))
# <run id>:<binary> of every top-level and unit run.
RUN_BINS := $(foreach c,$(TB_CONFIGS),$(foreach r,$(TB_RUNS_$(c)),$(c)/$(r):$(call tb_bin,$(c)))) \
    $(foreach r,$(UNIT_RUNS),unit/$(notdir $(r)):$(call unit_bin,$(basename $(r))))
cov-runs: design $(TB_BINS) $(UNIT_BINS)
	@stale=""; for p in $(RUN_BINS); do r=$(BUILD)/test/$${p%%:*}.res; b=$${p#*:}; \
	    [ -f "$$r" ] && [ -f "$$b" ] && [ "$$r" -nt "$$b" ] || stale="$$stale $$r"; done; \
	    [ -z "$$stale" ] || { echo "coverage: running $$(wc -w <<< "$$stale") runs again"; \
	    $(MAKE) --no-print-directory $$stale; }

coverage: design tools $(if $(filter test,$(MAKECMDGOALS)),test)
	@test "$(COVERAGE)" = 1 || { echo "ERROR: make coverage needs COVERAGE=1 builds" >&2; exit 1; }
	@$(MAKE) --no-print-directory cov-runs
	@dv/scripts/coverage.sh $(BUILD)/test $(BUILD)/coverage "$(COV_GATED)" \
	    $(TB_IDS) $(UNIT_IDS)

# ------------------------------------------------------------------------------------------
# mutants: the one-line RTL faults of dv/mutants/mutants.tsv, each applied to a copy of rtl/,
# built in the smallest configuration holding its line and run with its test; a kill counts
# only when the row's checker reports it, and a row marked eqy: is proved equivalent by its eqy
# template of dv/formal (dv/scripts/mutants.sh, doc/test_plan.rst).
# mutants-draw draws the table's lines once (dv/scripts/mutants_draw.sh).
# ------------------------------------------------------------------------------------------
# Rows side by side: half of JOBS (each row's build compiles with two jobs).
MUTANT_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
MUTANT_TABLE ?= dv/mutants/mutants.tsv
# Jobs of an eqy proof of a row marked eqy: in the table (dv/scripts/mutant_eqy.sh).
EQY_JOBS ?= 2
mutants: design tools
	@JOBS=$(MUTANT_JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) EQY_JOBS=$(EQY_JOBS) \
	    dv/scripts/mutants.sh $(MUTANT_TABLE) $(BUILD)/mutants

mutants-draw:
	@dv/scripts/mutants_draw.sh $(MUTANT_TABLE)

# ------------------------------------------------------------------------------------------
# ci: the steps of .ci/run side by side under this make's job server (JOBS jobs in all): lint,
# elab, formal, mutants and test-bugs need nothing of make test and start with it; coverage
# needs its runs. (elab's Yosys elaboration of Gateway, with the RAMs as macros, peaks at about
# 1.1 GB: doc/test_plan.rst, "CI time".) Each step is a make of its own (.ci/step) whose output
# goes to $(BUILD)/ci/<step>.log and is printed when the step ends, with its time and CPU
# seconds; $(BUILD)/ci/<step>.status holds its verdict. make test is listed first, since the
# Gateway testbench build is the longest chain; the mutant and test-bug tables next.
# ------------------------------------------------------------------------------------------
CI_STEPS := test mutants test-bugs elab formal lint coverage
ci: $(addprefix ci-,$(CI_STEPS))
ci-coverage: ci-test
$(addprefix ci-,$(CI_STEPS)): ci-%: FORCE
	+@MAKE='$(MAKE)' .ci/step $* $(BUILD)/ci

# ------------------------------------------------------------------------------------------
# synth-units: per-unit synthesis on ASAP7 (stock OpenROAD flow) and OpenSTA, outside CI;
# doc/synthesis.rst. Fails on a failed step and on negative setup slack.
# ------------------------------------------------------------------------------------------
SYNTH_UNITS ?= bank port_fe xbar mem_mgr pf maint regs
SYNTH_JOBS ?= 2
synth-units:
	@NUM_CORES=$(or $(NUM_CORES),2) syn/synth_unit.sh -o $(BUILD)/synth -j $(SYNTH_JOBS) \
	    $(SYNTH_UNITS)

# synth: the whole top level axl_l2c of each configuration of SYNTH_TOPS (syn/top/<cfg>.mk),
# one at a time (Controller first, the smaller), into $(BUILD)/synth/top/; the same script,
# with the hierarchy kept and a table per instance of the top level. A whole Gateway takes hours
# of Yosys and several GB: SYNTH_TIMEOUT and STA_TIMEOUT (seconds) are raised to match.
SYNTH_TOPS ?= controller gateway
synth:
	@NUM_CORES=$(or $(NUM_CORES),2) SYNTH_TIMEOUT=$(or $(SYNTH_TIMEOUT),21600) \
	    STA_TIMEOUT=$(or $(STA_TIMEOUT),7200) \
	    syn/synth_unit.sh -d syn/top -o $(BUILD)/synth/top -j 1 $(SYNTH_TOPS)

# ------------------------------------------------------------------------------------------
# Register map (rtl/regs/regs.mk): regs-gen regenerates the C header, IP-XACT, register tables
# and offset package from the SystemRDL description; lint-regs, part of lint, fails when a
# committed output differs from a fresh generation.
# ------------------------------------------------------------------------------------------
include rtl/regs/regs.mk
include syn/pnr/pnr.mk
lint: lint-regs

# SRAM macro list per configuration (syn/macros.mk).
include syn/macros.mk

# The signal table of doc/integration.rst against the top level's ports (lint/signal_table.py).
.PHONY: lint-integ
lint: lint-integ
lint-integ: $(BUILD)/lint/signal_table.ok
$(BUILD)/lint/signal_table.ok: $(TOP_SRC) doc/integration.rst lint/signal_table.py
	@mkdir -p $(@D)
	@python3 lint/signal_table.py $(TOP_SRC) doc/integration.rst
	@touch $@

# The synthesis wrappers of syn/wrap/ (the tops of make synth-units and make pnr) each linted
# as their own top with the unit they wrap: a unit port that a wrapper does not pass through
# (Verilator PINMISSING) would drop that port's logic from the unit's synthesis and layout.
WRAP_UNITS := $(basename $(notdir $(wildcard syn/units/*.mk)))
wrap_unit_f = $(shell sed -n 's/^AXL_UNIT_F *= *//p' syn/units/$(1).mk)
.PHONY: lint-wrap
lint: lint-wrap
lint-wrap: $(foreach u,$(WRAP_UNITS),$(BUILD)/lint/wrap/$(u).ok)
$(BUILD)/lint/wrap/%.ok: syn/wrap/axl_syn_%.sv syn/units/%.mk $(ALL_SRCS) $(wildcard lint/*) \
    | tools
	@mkdir -p $(@D)
	@echo "lint wrapper axl_syn_$*"
	@test -n "$(call wrap_unit_f,$*)" || { echo "ERROR: no AXL_UNIT_F in syn/units/$*.mk" >&2; \
	    exit 1; }
	@$(VL_LINT) lint/verilator_unit.vlt $(UNIT_BASE) -f rtl/common/common.f \
	    -f $(call wrap_unit_f,$*) $< --top-module axl_syn_$* > $(@D)/$*.log 2>&1 \
	    || { cat $(@D)/$*.log; echo "ERROR: Verilator lint of wrapper axl_syn_$* failed" >&2; \
	         exit 1; }
	@touch $@
