# Alphard-PHY build and verification targets

SHELL      := /bin/bash
PDK_ROOT   ?= /opt/pdk
LIB_DIR    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
LIB_TYP    := $(LIB_DIR)/sg13g2_stdcell_typ_1p20V_25C.lib
LIB_SLOW   := $(LIB_DIR)/sg13g2_stdcell_slow_1p08V_125C.lib
BUILD_DIR  := build
BUILDS     := g t
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3

.PHONY: all lint test elab synth synth-units help clean

all: lint elab test

help:
	@echo "lint   Verilator -Wall and slang on both builds"
	@echo "elab   Yosys elaboration checks on both builds"
	@echo "test   self-checking unit and top-level tests"
	@echo "synth  Yosys synthesis of both builds on IHP SG13G2 with area per unit"

# Lint each shipped build; waivers and their reasons are in dv/lint/waivers.vlt
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator build $$b"; \
	  $(VERILATOR) --lint-only -Wall dv/lint/waivers.vlt -f rtl/alp_build_$$b.f --top-module alp_top; \
	  echo "lint: slang build $$b"; \
	  $(SLANG) -f rtl/alp_build_$$b.f --top alp_top -Weverything -Wno-unused-but-set-net -q; \
	done; echo "lint: clean"

elab:
	@set -e; for b in $(BUILDS); do \
	  ALP_BUILD=$$b ALP_FLIST=rtl/alp_build_$$b.f ALP_LIBERTY=$(LIB_TYP) \
	    $(YOSYS) -q -c syn/elab.tcl; \
	done

test:
	$(PYTHON) dv/scripts/run_tests.py $(TESTS)

clean:
	rm -rf $(BUILD_DIR)
