# make pnr: layout of the Controller units with the stock OpenROAD flow on ASAP7, outside CI
# (doc/synthesis.rst, section "Layout"). Included by the Makefile.
#
# Each unit of PNR_UNITS runs the whole flow (synthesis to the finished, routed block) with
# syn/pnr/config.mk into $(BUILD)/pnr/<unit>/ (the flow's WORK_HOME), one unit at a time with
# NUM_CORES threads; then syn/pnr/report.py reads the flow's reports into
# $(BUILD)/pnr/table.txt. The target fails when a unit's flow fails or times out, and when the
# table finds a missing report, an unrouted net, a router DRC violation or a negative setup or
# hold slack at either corner. The units past 40,000 cells on Controller (port front end,
# bank) are not in the list (doc/known_issues.rst).
PNR_UNITS ?= mem_mgr maint pf regs xbar
PNR_CORES ?= $(or $(NUM_CORES),3)
# Seconds of the whole flow per unit.
PNR_TIMEOUT ?= 7200

.PHONY: pnr pnr-table
pnr:
	@test -n "$$FLOW_HOME" && test -f "$$FLOW_HOME/Makefile" \
	    || { echo "ERROR: FLOW_HOME does not name the OpenROAD flow" >&2; exit 1; }
	@rc=0; for u in $(PNR_UNITS); do \
	  test -f syn/units/$$u.mk || { echo "ERROR: no syn/units/$$u.mk" >&2; rc=1; continue; }; \
	  dir=$(abspath $(BUILD))/pnr/$$u; rm -rf $$dir; mkdir -p $$dir; \
	  echo "pnr $$u: $$dir/flow.log"; start=$$(date +%s); \
	  ( unset MAKEFLAGS MFLAGS MAKELEVEL; AXL_PNR_UNIT=$$u timeout $(PNR_TIMEOUT) \
	    $(MAKE) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	    WORK_HOME=$$dir NUM_CORES=$(PNR_CORES) ) > $$dir/flow.log 2>&1; st=$$?; \
	  echo "flow_status=$$st" > $$dir/run.txt; \
	  echo "run_seconds=$$(( $$(date +%s) - start ))" >> $$dir/run.txt; \
	  [ $$st -eq 0 ] || { echo "pnr $$u: flow failed ($$st), see $$dir/flow.log" >&2; rc=1; }; \
	done; \
	syn/pnr/report.py $(BUILD)/pnr $(PNR_UNITS) || rc=1; exit $$rc

# The table of the units already laid out, without running the flow.
pnr-table:
	@syn/pnr/report.py $(BUILD)/pnr $(PNR_UNITS)

# ------------------------------------------------------------------------------------------
# make gatesim: the synthesized netlist of the whole top level, Controller configuration,
# outside CI (doc/synthesis.rst, section "Gate level"):
# - one top-level test (GL_TEST, seed GL_SEED) of the class-based testbench in Verilator, on
#   the netlist with the platform's standard-cell models and the macro models of
#   rtl/common/asap7 (dv/gl/gl.f, dv/gl/axl_gl_tb_top.sv);
# - the reset check in Icarus (four-state): every flop and macro word starts X, the resets
#   are released with every valid low and every payload input X, and every control output
#   must be known after reset (dv/gl/axl_gl_xreset_tb.sv).
# The netlist is the stock flow's synthesis of syn/top/controller.mk (the settings of make
# synth) into $(BUILD)/gl/synth; GL_NETLIST names another one (that of make synth).
# ------------------------------------------------------------------------------------------
GL_DIR := $(BUILD)/gl
GL_NETLIST ?= $(GL_DIR)/synth/results/asap7/axl_l2c_controller/base/1_2_yosys.v
GL_TEST ?= smoke
GL_SEED ?= 1
GL_SYNTH_TIMEOUT ?= 5400
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(sort $(wildcard $(GL_CELL_DIR)/*RVT*.v)) $(GL_CELL_DIR)/empty.v
# The cell models' specify blocks, timescales and primitives raise warnings of no meaning here.
GL_VL_WAIVE := -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Wno-lint -Wno-style -Wno-MULTIDRIVEN
# The netlist is large generated C++ for a short run: compiled without optimization (variables
# of Verilator's makefile).
GL_VL_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: gatesim gatesim-test gatesim-xreset gatesim-xreset-bug
gatesim: gatesim-test gatesim-xreset

$(GL_DIR)/synth/results/asap7/axl_l2c_controller/base/1_2_yosys.v: $(ALL_SRCS) cfg.mk \
    syn/flow.mk syn/top/controller.mk
	@test -n "$$FLOW_HOME" && test -f "$$FLOW_HOME/Makefile" \
	    || { echo "ERROR: FLOW_HOME does not name the OpenROAD flow" >&2; exit 1; }
	@echo "gatesim: synthesis of axl_l2c, Controller: $(GL_DIR)/synth.log"
	@rm -rf $(GL_DIR)/synth; mkdir -p $(GL_DIR)
	@( unset MAKEFLAGS MFLAGS MAKELEVEL; timeout $(GL_SYNTH_TIMEOUT) $(MAKE) \
	    -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/top/controller.mk \
	    WORK_HOME=$(abspath $(GL_DIR))/synth NUM_CORES=$(or $(NUM_CORES),2) synth ) \
	    > $(GL_DIR)/synth.log 2>&1 || { echo "gatesim: synthesis failed" >&2; exit 1; }
	@test -s $@ || { echo "gatesim: no netlist $@" >&2; exit 1; }

# Two steps, so that a finished Verilator step (86 minutes on the loaded machine for the
# Controller netlist) is not repeated when the C++ step fails or is stopped.
$(GL_DIR)/obj/Vaxl_gl_tb_top.mk: $(GL_NETLIST) $(ALL_SRCS) cfg.mk
	@mkdir -p $(@D)
	@echo "gatesim: Verilator step of the netlist testbench: $(@D)/build.log"
	@$(VL_SIM) $(GL_VL_WAIVE) -j $(or $(NUM_CORES),2) -Mdir $(@D) -f dv/gl/gl.f \
	    $(GL_CELLS) $(GL_NETLIST) --top-module axl_gl_tb_top \
	    $(call vl_params,controller) > $(@D)/build.log 2>&1 \
	    || { rm -f $@; echo "gatesim: Verilator step failed: $(@D)/build.log" >&2; exit 1; }

$(GL_DIR)/obj/Vaxl_gl_tb_top: $(GL_DIR)/obj/Vaxl_gl_tb_top.mk
	@echo "gatesim: C++ step of the netlist testbench: $(@D)/build_cpp.log"
	@$(MAKE) --no-print-directory -C $(@D) -f Vaxl_gl_tb_top.mk $(GL_VL_OPT) \
	    -j $(or $(NUM_CORES),2) Vaxl_gl_tb_top > $(@D)/build_cpp.log 2>&1 \
	    || { rm -f $@; echo "gatesim: C++ step failed: $(@D)/build_cpp.log" >&2; exit 1; }

# The run's verdict is that of dv/scripts/run_test.sh (exit status, TEST PASSED, no error).
gatesim-test: $(GL_DIR)/obj/Vaxl_gl_tb_top
	@TEST_TIMEOUT=$(or $(GL_TEST_TIMEOUT),3600) dv/scripts/run_test.sh $< \
	    $(GL_DIR)/test/$(GL_TEST).$(GL_SEED).log $(GL_DIR)/test/$(GL_TEST).$(GL_SEED).res \
	    $(GL_SEED) +test=$(GL_TEST)
	@echo "gatesim $(GL_TEST).$(GL_SEED): $$(cat $(GL_DIR)/test/$(GL_TEST).$(GL_SEED).res)"
	@grep -q '^PASS' $(GL_DIR)/test/$(GL_TEST).$(GL_SEED).res

# Icarus: the platform's four-state cell models, the four-state macro models of dv/gl/x in place
# of the two-state ones, assertions off (Icarus runs no concurrent assertions). A port-width
# mismatch (a netlist of another configuration) fails the build.
GL_IV_FILES := dv/gl/axl_gl_xreset_tb.sv dv/gl/x/axl_fakeram_model.v \
    dv/gl/x/axl_fakeregfile_model.v \
    $(wildcard rtl/common/asap7/fake*.sv)
# The Icarus build and run of the reset check on netlist $(1) in folder $(2): leaves $(2)/run.log
# and fails only when the build fails, the ports do not match or the run times out or crashes
# (the run's verdict is read by the caller).
define gl_xreset_run
	@mkdir -p $(2)
	@echo "gatesim: Icarus reset check of $(1): $(2)/"
	@iverilog -g2012 -D AXL_ASSERT_OFF -I rtl/include -s axl_gl_xreset_tb \
	    -o $(2)/xreset.vvp $(GL_IV_FILES) $(GL_CELLS) $(1) \
	    > $(2)/build.log 2>&1 \
	    || { echo "gatesim: Icarus build failed: $(2)/build.log" >&2; exit 1; }
	@! grep -i 'port .*expects\|padding\|width' $(2)/build.log \
	    || { echo "gatesim: port width mismatch: $(2)/build.log" >&2; exit 1; }
	@start=$$(date +%s); timeout $(or $(GL_XRESET_TIMEOUT),3600) \
	    vvp -n $(2)/xreset.vvp > $(2)/run.log 2>&1; st=$$?; \
	    echo "gatesim: Icarus run $$(( $$(date +%s) - start )) s, status $$st"; \
	    grep -v '^VCD' $(2)/run.log | tail -40; \
	    grep -q '^XRESET \(PASSED\|FAILED\)' $(2)/run.log \
	    || { echo "gatesim: the reset check gave no verdict: $(2)/run.log" >&2; exit 1; }
endef

gatesim-xreset: $(GL_NETLIST) $(GL_IV_FILES)
	$(call gl_xreset_run,$(GL_NETLIST),$(GL_DIR)/xreset)
	@grep -q '^XRESET PASSED' $(GL_DIR)/xreset/run.log

# gatesim-xreset-bug: the reset check shown failing on a deliberate test bug (doc/test_bugs.rst,
# "Gate level"): dv/gl/xreset_bug.py copies the netlist with the asynchronous reset of the one
# flop named by GL_XBUG_INST inside the module named by GL_XBUG_MODULE (regular expressions)
# tied inactive, and the check on that copy must fail and name GL_XBUG_OUTPUT among the unknown
# outputs. The netlist itself is not changed. Default: the B valid register of port 0's write
# response table (axl_fe_wr_resp's b_valid_q, which the flow names after the output it drives).
GL_XBUG_MODULE ?= ^axl_fe_wr_resp\$$axl_l2c\.gen_port\[0\]\.
GL_XBUG_INST ?= ^b_valid_o\$$
GL_XBUG_OUTPUT ?= s_axi_bvalid_o[0]
gatesim-xreset-bug: $(GL_NETLIST) $(GL_IV_FILES) dv/gl/xreset_bug.py
	@mkdir -p $(GL_DIR)/xreset_bug
	@dv/gl/xreset_bug.py $(GL_NETLIST) $(GL_DIR)/xreset_bug/netlist.v '$(GL_XBUG_MODULE)' \
	    '$(GL_XBUG_INST)'
	$(call gl_xreset_run,$(GL_DIR)/xreset_bug/netlist.v,$(GL_DIR)/xreset_bug)
	@if grep -q '^XRESET FAILED' $(GL_DIR)/xreset_bug/run.log \
	    && grep -qF 'unknown after reset: $(GL_XBUG_OUTPUT) ' $(GL_DIR)/xreset_bug/run.log; then \
	  echo "gatesim-xreset-bug: CAUGHT: $(GL_XBUG_OUTPUT) unknown after reset"; \
	else \
	  echo "gatesim-xreset-bug: NOT CAUGHT: the check did not name $(GL_XBUG_OUTPUT)" >&2; \
	  exit 1; \
	fi
