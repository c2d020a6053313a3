# Register map generation, included from the Makefile.
#   make regs-gen    regenerate the committed outputs from rtl/regs/axl_l2c_regs.rdl
#   make lint-regs   regenerate into $(BUILD)/regs/gen and fail when a committed output differs
#                    (the IP-XACT component of the top level, rtl/top/axl_l2c.xml, among them)
# PeakRDL and systemrdl-compiler come from PyPI at the versions of rtl/regs/requirements.txt,
# installed into a venv under the build folder (needs python3 with venv and a reachable PyPI).

REGS_RDL := rtl/regs/axl_l2c_regs.rdl
REGS_GEN_PY := rtl/regs/axl_regs_gen.py
REGS_REQ := rtl/regs/requirements.txt
REGS_VENV := $(BUILD)/regs/venv
REGS_PY := $(REGS_VENV)/bin/python
REGS_PEAKRDL := $(REGS_VENV)/bin/peakrdl
# Committed outputs and their generated copies. The C header is generated under its own name, so
# that its include guard is AXL_L2C_REGS_H.
REGS_OUTS := sw/axl_l2c_regs.h rtl/regs/axl_l2c_regs.xml doc/registers_map.inc \
    rtl/regs/axl_regs_map_pkg.sv rtl/top/axl_l2c.xml
# The IP-XACT component of the top level: its ports, parameters and file sets from the top level
# and the file lists, its register map from the PeakRDL export above.
REGS_COMP_PY := rtl/top/axl_l2c_ipxact.py
REGS_COMP_SRCS := $(REGS_COMP_PY) rtl/top/axl_l2c.sv lint/signal_table.py \
    $(shell find rtl -name '*.f') $(wildcard sw/*)
REGS_GEN_DIR := $(BUILD)/regs/gen
REGS_IPXACT_ARGS := --vendor axial-l2c --library l2c --name axl_l2c_regs --version 1.0

.PHONY: regs-gen lint-regs

$(REGS_VENV)/.ok: $(REGS_REQ)
	@$(call need,python3)
	@echo "install register generators into $(REGS_VENV)"
	@rm -rf $(REGS_VENV)
	@python3 -m venv $(REGS_VENV)
	@$(REGS_PY) -m pip install --quiet --disable-pip-version-check --no-deps -r $(REGS_REQ)
	@$(REGS_PY) -m pip check --disable-pip-version-check > /dev/null
	@touch $@

# All four outputs of one RDL compile, written into directory $(1).
define regs_generate
	@mkdir -p $(1)
	@mkdir -p $(1)/cheader
	@$(REGS_PEAKRDL) c-header $(REGS_RDL) -o $(1)/cheader/axl_l2c_regs.h
	@{ echo "/* Generated from $(REGS_RDL) by PeakRDL-cheader (make regs-gen); do not edit. */"; \
	   cat $(1)/cheader/axl_l2c_regs.h; } > $(1)/axl_l2c_regs.h
	@$(REGS_PEAKRDL) ip-xact $(REGS_RDL) $(REGS_IPXACT_ARGS) -o $(1)/axl_l2c_regs.xml.tmp
	@sed '1a <!-- Generated from $(REGS_RDL) (make regs-gen); do not edit. -->' \
	    $(1)/axl_l2c_regs.xml.tmp > $(1)/axl_l2c_regs.xml
	@rm -f $(1)/axl_l2c_regs.xml.tmp
	@$(REGS_PY) $(REGS_GEN_PY) $(REGS_RDL) --rst $(1)/registers_map.inc \
	    --sv $(1)/axl_regs_map_pkg.sv
	@$(VFORMAT) --column_limit=100 --indentation_spaces=2 --wrap_spaces=4 --inplace \
	    $(1)/axl_regs_map_pkg.sv
	@$(REGS_PY) $(REGS_COMP_PY) $(1)/axl_l2c.xml $(1)/axl_l2c_regs.xml > /dev/null
	@$(REGS_PY) -c 'import sys, xml.dom.minidom as m; [m.parse(f) for f in sys.argv[1:]]' \
	    $(1)/axl_l2c.xml $(1)/axl_l2c_regs.xml
endef

$(REGS_GEN_DIR)/.ok: $(REGS_RDL) $(REGS_GEN_PY) rtl/regs/regs.mk $(REGS_VENV)/.ok $(REGS_COMP_SRCS)
	$(call regs_generate,$(REGS_GEN_DIR))
	@touch $@

# Copies the generated files over the committed ones.
regs-gen: $(REGS_GEN_DIR)/.ok
	@for f in $(REGS_OUTS); do cp $(REGS_GEN_DIR)/$$(basename $$f) $$f; done
	@echo "regs-gen: $(REGS_OUTS) regenerated from $(REGS_RDL)"

lint-regs: $(REGS_GEN_DIR)/.ok
	@rc=0; for f in $(REGS_OUTS); do \
	    if ! diff -q $(REGS_GEN_DIR)/$$(basename $$f) $$f > /dev/null; then \
	        echo "ERROR: $$f differs from $(REGS_RDL); run make regs-gen" >&2; rc=1; fi; \
	done; exit $$rc
	@echo "lint-regs: $(words $(REGS_OUTS)) generated register files match $(REGS_RDL)"
