# SRAM macro list per configuration, included from the Makefile.
#   make macros   the ASAP7 macros of each configuration of CONFIGS, counted in its elaborated
#                 design: $(BUILD)/macros/<cfg>.txt, one "macro count" line each and a total
# The design is read as the layout flow reads it (SYNTHESIS and AXL_ASAP7, the file list
# rtl/common/asap7/asap7.f first); the flow's clock-gate cell OPENROAD_CLKGATE, which the flow
# maps onto the platform's ICG, is a black box here.

MACRO_LISTS := $(foreach c,$(CONFIGS),$(BUILD)/macros/$(c).txt)

.PHONY: macros
macros: design $(MACRO_LISTS)
	@for f in $(MACRO_LISTS); do echo "== $$f"; cat $$f; done

$(BUILD)/macros/%.txt: $(ALL_SRCS) cfg.mk syn/macros.ys syn/macros.mk | tools
	@mkdir -p $(@D)
	@echo "macro list of $(TOP) configuration $*"
	@printf '(* blackbox *)\nmodule OPENROAD_CLKGATE (\n    input  CK,\n    input  E,\n    output GCK\n);\nendmodule\n' \
	    > $(@D)/icg_stub.sv
	@$(YOSYS) -q -l $(@D)/$*.log -p 'read_slang -D SYNTHESIS -D AXL_ASAP7 $(@D)/icg_stub.sv \
	    -f rtl/common/asap7/asap7.f -f $(DESIGN_F) --top $(TOP) $(call sl_params,$*); \
	    script syn/macros.ys' > /dev/null 2>&1 \
	    || { tail -n 20 $(@D)/$*.log; echo "ERROR: elaboration for the macro list of $* failed" >&2; \
	         exit 1; }
	@awk '/Printing statistics/ {on = 1} on && $$2 ~ /^(fakeram|fakeregfile)/ {print $$2, $$1; \
	    n += $$1} END {if (!on) exit 1; print "total", n + 0}' $(@D)/$*.log > $@.tmp \
	    || { rm -f $@.tmp; echo "ERROR: no statistics in $(@D)/$*.log" >&2; exit 1; }
	@mv $@.tmp $@
