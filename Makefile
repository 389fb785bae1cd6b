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
OPENROAD   ?= openroad
export FLOW_HOME ?= /opt/orfs/flow

# Python environment in the build folder, first on the path of every recipe, because the
# system Python is externally managed and refuses pip installs
# The distribution's interpreter makes the environment even where another Python comes first
# on the path, because the pinned packages are built for it
SYSTEM_PYTHON ?= /usr/bin/python3
VENV       := $(CURDIR)/$(BUILD_DIR)/venv
PYTHON     := $(VENV)/bin/python3
BASE_PATH  := $(PATH)
export PATH := $(VENV)/bin:$(BASE_PATH)
export VIRTUAL_ENV := $(VENV)

.PHONY: all venv lint test test-long elab synth synth-units coverage formal mutants pnr gls xreset help clean

all: lint elab test

help:
	@echo "venv   Python environment in $(BUILD_DIR)/venv with dv/requirements.txt"
	@echo "lint   Verilator -Wall and slang on both builds"
	@echo "elab   Yosys elaboration checks on both builds"
	@echo "test   self-checking unit and top-level tests"
	@echo "test-long  top-level runs past the CI time aim"
	@echo "synth  Yosys synthesis of both builds on IHP SG13G2 with area per unit"
	@echo "synth-units  Yosys synthesis of alp_ec, alp_next and alp_ffe alone"
	@echo "pnr    layout of every unit of both builds with OpenROAD-flow-scripts and its sign-off checks"
	@echo "coverage  line, branch and cover-point coverage of the RTL"
	@echo "formal SymbiYosys proofs"
	@echo "mutants  the mutant table, each mutant against its test"

# Create the environment from the system Python, or recreate it when the requirements changed
# or its interpreter no longer runs
venv:
	@set -e; \
	if $(PYTHON) -c '' 2>/dev/null && cmp -s dv/requirements.txt $(VENV)/requirements.txt; then \
	  echo "venv: $(VENV) is current"; \
	else \
	  echo "venv: creating $(VENV)"; \
	  $(SYSTEM_PYTHON) -m venv --clear $(VENV); \
	  $(PYTHON) -m pip install --quiet --disable-pip-version-check --no-cache-dir -r dv/requirements.txt; \
	  cp dv/requirements.txt $(VENV)/requirements.txt; \
	  echo "venv: $$($(PYTHON) --version) with $$(tr '\n' ' ' < dv/requirements.txt)"; \
	fi

# Lint each shipped build; Verilator waivers and their reasons are in dv/lint/waivers.vlt.
# slang fails on any warning except unused-but-set-net: nets named unused_* collect
# bits that are dropped on purpose, and Verilator's UNUSEDSIGNAL check reports the rest.
# Every page under doc/ is then parsed with docutils, and any warning fails lint.
lint: venv
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator build $$b"; \
	  $(VERILATOR) --lint-only -Wall dv/lint/waivers.vlt -f rtl/alp_build_$$b.f --top-module alp_top; \
	  echo "lint: slang build $$b"; \
	  $(SLANG) -f rtl/alp_build_$$b.f --top alp_top -Weverything -Wno-unused-but-set-net -Werror -q; \
	done; \
	echo "lint: documents"; \
	$(PYTHON) dv/scripts/check_docs.py; \
	echo "lint: clean"

elab:
	@set -e; for b in $(BUILDS); do \
	  ALP_BUILD=$$b ALP_FLIST=rtl/alp_build_$$b.f ALP_LIBERTY=$(LIB_TYP) \
	    $(YOSYS) -q -c syn/elab.tcl; \
	done

test: venv
	$(PYTHON) dv/scripts/run_tests.py $(TESTS)

# Runs past the CI time aim; their times are in the README
test-long: venv
	$(PYTHON) dv/scripts/run_tests.py --long --log-dir build/logs-long $(TESTS)

# Full builds with area per unit against the budget, then slow-corner timing of build G;
# reports go to build/synth/
synth: venv
	@mkdir -p $(BUILD_DIR)/synth
	@set -e; for b in $(BUILDS); do \
	  echo "synth: build $$b"; \
	  ALP_TOP=alp_top ALP_FLIST=rtl/alp_build_$$b.f ALP_LIBERTY=$(LIB_TYP) \
	    ALP_NETLIST=$(BUILD_DIR)/synth/alp_top_$$b.v \
	    $(YOSYS) -q -c syn/synth.tcl > $(BUILD_DIR)/synth/alp_top_$$b.log 2>&1; \
	  $(PYTHON) syn/area_report.py --budget $(BUILD_DIR)/synth/alp_top_$$b.log; \
	done
	@echo "sta: build G, slow corner, 16 ns"
	@ALP_NETLIST=$(BUILD_DIR)/synth/alp_top_g.v ALP_LIBERTY_SLOW=$(LIB_SLOW) \
	  $(OPENROAD) -no_init -exit syn/sta_top.tcl > $(BUILD_DIR)/synth/sta_top_g.log 2>&1
	@$(PYTHON) syn/slack_report.py $(BUILD_DIR)/synth/sta_top_g.log

synth-units: venv
	@mkdir -p $(BUILD_DIR)/synth
	@set -e; for u in alp_ec alp_next alp_ffe; do \
	  echo "synth: $$u"; \
	  ALP_TOP=$$u ALP_FLIST=rtl/alp_build_g.f ALP_LIBERTY=$(LIB_TYP) \
	    $(YOSYS) -q -c syn/synth.tcl > $(BUILD_DIR)/synth/$$u.log 2>&1; \
	  $(PYTHON) syn/area_report.py $(BUILD_DIR)/synth/$$u.log; \
	done

# Every mutant of dv/mutants/mutants.tsv that is not pending, each on a copy, four at once
MUTANT_JOBS ?= 4
mutants: venv
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

# SymbiYosys proofs; each script fails on anything but a pass
formal:
	@set -e; for proof in dv/formal/*/run.sh; do \
	  echo "formal: $$proof"; bash $$proof; \
	done

# Line, branch and cover-point coverage of the RTL over the unit and top-level tests
coverage: venv
	$(PYTHON) dv/scripts/coverage.py

# Layout of every unit of both builds, each from syn/pnr/config.mk and syn/alp.sdc, then the
# sign-off checks of syn/pnr/signoff.tcl; work folders and the summary go to build/pnr/
PNR_JOBS ?= 4
pnr: venv
	$(PYTHON) syn/pnr.py --jobs $(PNR_JOBS)

# Targets not built yet
gls xreset:
	@echo "$@: not built yet, see doc/known_issues.rst"; exit 1

clean:
	rm -rf $(BUILD_DIR)
