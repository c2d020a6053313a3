# SRAM macro list per configuration, included from the Makefile.
#   make macros   the ASAP7 macros of each configuration of CONFIGS, counted in its elaborated
#                 design: $(BUILD)/macros/<cfg>.txt, one "macro count" line each and a total
# The design is read as the layout flow reads it (SYNTHESIS and AXL_ASAP7, the file list
# rtl/common/asap7/asap7.f first, which also holds the black-box module of the platform's
# integrated clock gate that the clock-gate wrapper instantiates).

MACRO_LISTS := $(foreach c,$(CONFIGS),$(BUILD)/macros/$(c).txt)
# The read command of one configuration, on one line: a backslash-newline inside the quoted
# Yosys script would reach read_slang as an argument.
MACRO_READ = read_slang -D SYNTHESIS -D AXL_ASAP7 -f rtl/common/asap7/asap7.f -f $(DESIGN_F) \
    --top $(TOP) $(call sl_params,$*)

.PHONY: macros
macros: design $(MACRO_LISTS)
	@for f in $(MACRO_LISTS); do echo "== $$f"; cat $$f; done

$(BUILD)/macros/%.txt: $(ALL_SRCS) cfg.mk syn/macros.ys syn/macros.mk | tools
	@mkdir -p $(@D)
	@echo "macro list of $(TOP) configuration $*"
	@$(YOSYS) -q -l $(@D)/$*.log -p '$(MACRO_READ); script syn/macros.ys' > /dev/null 2>&1 \
	    || { tail -n 20 $(@D)/$*.log; echo "ERROR: elaboration for the macro list of $* failed" >&2; \
	         exit 1; }
	@awk '/Printing statistics/ {on = 1} on && $$2 ~ /^(fakeram|fakeregfile)/ {print $$2, $$1; \
	    n += $$1} END {if (!on) exit 1; print "total", n + 0}' $(@D)/$*.log > $@.tmp \
	    || { rm -f $@.tmp; echo "ERROR: no statistics in $(@D)/$*.log" >&2; exit 1; }
	@mv $@.tmp $@
