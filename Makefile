SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

PYTHON ?= python3
BUILD := build
TOP_LIST := rtl/itc_top.f
CHECKER_LIST := rtl/itc_chk.f
# every list in rtl/ is a build whose top module is named after the list, except the checker list
BUILD_LISTS := $(filter-out $(CHECKER_LIST),$(wildcard rtl/*.f))
WAIVERS := $(wildcard dv/lint/waivers.vlt)
FLATTEN := $(PYTHON) dv/itc_env/build.py flatten
MODEL_TESTS := $(wildcard dv/tests/test_*_stats.py)
TEST_FILES := $(wildcard dv/tests/test_*.py) $(wildcard dv/unit/*/test_*.py)
# the long files run each case in a process of its own, the others in groups
SLOW_TESTS := $(addprefix dv/tests/,test_agreement.py test_ranging_target.py test_rx.py test_payload.py test_rx_track.py test_sts.py \
  test_clock_offset.py test_acq_opening.py test_listen_stats.py test_abort_restart.py test_rx_slip.py test_listen.py \
  test_long_sweep.py test_full_scale.py test_invariant_codes.py test_sts_tolerance.py \
  test_loop_and_interpolation.py test_first_path_window.py)
TEST_ORDER := $(filter $(SLOW_TESTS),$(TEST_FILES)) $(filter-out $(SLOW_TESTS),$(TEST_FILES))
TEST_JOBS ?= $(shell nproc)

export PYTHONPATH := $(CURDIR)/dv$(if $(PYTHONPATH),:$(PYTHONPATH))
# compiled Python goes to the build folder, not next to the sources, and is reused by every later process
unexport PYTHONDONTWRITEBYTECODE
export PYTHONPYCACHEPREFIX := $(abspath $(BUILD))/pycache
# one BLAS thread per process, because the cases already fill the cores and each idle pool costs CPU at every numpy import
export OPENBLAS_NUM_THREADS := 1
# Verilator's makefiles compile through ccache when it is there, which spares the mutant copies most of a build
export OBJCACHE := $(if $(shell command -v ccache),ccache)

# COVERAGE=1 builds every model of make test with coverage and keeps the data for make coverage
COVERAGE ?= 0
# cocotb reads COVERAGE from the environment and would measure the Python code instead
unexport COVERAGE
COVERAGE_DIR := $(BUILD)/coverage
ifeq ($(COVERAGE),1)
export ITC_COVERAGE_DIR := $(abspath $(COVERAGE_DIR))/data
# instrumented models are kept apart, so that switching does not rebuild the plain ones
ITC_BUILD_ROOT ?= $(abspath $(COVERAGE_DIR))/sim
export ITC_BUILD_ROOT
export PYTHONPATH := $(CURDIR)/dv/coverage:$(PYTHONPATH)
COVERAGE_PLUGIN := -p itc_coverage
endif

.PHONY: all lint elab test coverage formal mutants synth pnr model clean

all: lint test elab

lint:
	@test -f $(TOP_LIST) || { echo "lint: $(TOP_LIST) is missing"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@for list in $(BUILD_LISTS); do \
	  top=$$(basename $$list .f); \
	  $(FLATTEN) $$list >$(BUILD)/lint/$$top.f; \
	  echo "lint: verilator $$list"; \
	  verilator --lint-only --quiet -Wall --top-module $$top $(WAIVERS) -f $(BUILD)/lint/$$top.f; \
	  echo "lint: slang $$list"; \
	  slang --quiet -Werror --top $$top -f $(BUILD)/lint/$$top.f; \
	done
	@if [ -f $(CHECKER_LIST) ]; then \
	  $(FLATTEN) $(TOP_LIST) $(CHECKER_LIST) >$(BUILD)/lint/itc_top_chk.f; \
	  echo "lint: verilator $(TOP_LIST) with $(CHECKER_LIST)"; \
	  verilator --lint-only --quiet -Wall --top-module itc_top $(WAIVERS) -f $(BUILD)/lint/itc_top_chk.f; \
	  echo "lint: slang $(TOP_LIST) with $(CHECKER_LIST)"; \
	  slang --quiet -Werror --top itc_top -f $(BUILD)/lint/itc_top_chk.f; \
	fi

# read_slang gives a never-assigned variable an x driver that check cannot see, so slang's analysis reports it first
elab:
	@test -f $(TOP_LIST) || { echo "elab: $(TOP_LIST) is missing"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@$(FLATTEN) $(TOP_LIST) >$(BUILD)/elab/itc_top.f
	slang --quiet -Wnone -Wunassigned-variable -Wundriven-net -Werror --top itc_top -f $(BUILD)/elab/itc_top.f
	@sed 's|@LIST@|$(BUILD)/elab/itc_top.f|' syn/elab.ys >$(BUILD)/elab/elab.ys
	@yosys -q -l $(BUILD)/elab/yosys.log -s $(BUILD)/elab/elab.ys || { grep -i -e warning -e error $(BUILD)/elab/yosys.log; exit 1; }
	@echo "elab: itc_top has no latch, loop, undriven or multiply driven net"

# as many pytest processes at once as the machine has cores, the longest files first
test:
	@rm -rf $(BUILD)/test
	@mkdir -p $(BUILD)/test
	@if [ "$(COVERAGE)" = 1 ]; then rm -rf $(COVERAGE_DIR)/data; mkdir -p $(COVERAGE_DIR)/data; touch $(COVERAGE_DIR)/data/started; fi
	@$(PYTHON) dv/itc_env/cases.py $(TEST_JOBS) $(BUILD)/test $(TEST_ORDER) --apart $(SLOW_TESTS) -- $(COVERAGE_PLUGIN)

model:
	@test -n "$(MODEL_TESTS)" || { echo "model: no dv/tests/test_*_stats.py"; exit 1; }
	$(PYTHON) -m pytest -p no:cacheprovider -q -rfEX $(MODEL_TESTS)

mutants:
	MUTANT_DIR=$(BUILD)/mutants MUTANT_BASELINE=$(BUILD)/test dv/mutants/run.sh

# checks the data of the last make test COVERAGE=1 with the same BUILD
coverage:
	@test -x dv/coverage/run.sh || { echo "coverage: dv/coverage/run.sh is missing"; exit 1; }
	dv/coverage/run.sh $(COVERAGE_DIR) $(BUILD)/test $(TEST_FILES)

FORMAL_JOBS := $(basename $(notdir $(wildcard syn/formal/*.sby)))

# the proofs run side by side, each in a folder of its own
formal:
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no syn/formal/*.sby"; exit 1; }
	@$(MAKE) --no-print-directory -k -O -j$(TEST_JOBS) $(addprefix formal-job/,$(FORMAL_JOBS))

formal-job/%:
	sby -f -d $(BUILD)/formal/$* syn/formal/$*.sby

# UNIT names one unit (itc_tx, itc_led, ...); the default is the whole block
UNIT ?= itc_top

# synthesis and floorplan, which report the timing of the netlist
synth:
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/synth/$(UNIT)
	$(MAKE) -C $(BUILD)/synth/$(UNIT) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(UNIT) WORK_HOME=$(CURDIR)/$(BUILD)/synth/$(UNIT) floorplan

pnr:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f syn/config.mk || { echo "pnr: syn/config.mk is missing"; exit 1; }
	@mkdir -p $(BUILD)/pnr/$(UNIT)
	$(MAKE) -C $(BUILD)/pnr/$(UNIT) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(UNIT) WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$(UNIT)

clean:
	rm -rf $(BUILD)

# one receive past marker + 2^15 symbols at L = 8 through itc_top, about 770,000 cycles, with its own build of a
# longer ADC player, so it stays out of make test
.PHONY: long-receive

long-receive:
	ITC_BUILD_ROOT=$${ITC_BUILD_ROOT:-$(abspath $(BUILD))} $(PYTHON) -m pytest -p no:cacheprovider -q -s -rfEX dv/tests/long_receive.py

# one long-preamble packet whose start-of-frame reference turns over, through itc_top, about 350,000 cycles on four
# instances, so it stays out of make test
.PHONY: turnover-packet

turnover-packet:
	ITC_BUILD_ROOT=$${ITC_BUILD_ROOT:-$(abspath $(BUILD))} $(PYTHON) -m pytest -p no:cacheprovider -q -s -rfEX dv/tests/turnover_packet.py

# per-corner timing and routed nets of each laid-out unit, then one results row per unit
PNR_UNITS ?= $(UNIT)

# gate-level runs take the netlist of make synth (GATE_FROM=synth) or of make pnr (GATE_FROM=pnr)
GATE_FROM ?= synth
GATE_STEM = $(if $(filter pnr,$(GATE_FROM)),6_final,1_2_yosys)
gate_netlist = $(BUILD)/$(GATE_FROM)/$(1)/results/asap7/$(1)/base/$(GATE_STEM).v
GATE_NETLIST ?= $(call gate_netlist,itc_tx)
GATE_LIMIT ?= 3600
# zero, or unknown until the reset release
GATE_INPUTS ?= zero

.PHONY: pnr-report pnr-clock-gate gate gate-reset gate-top

pnr-report:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr-report: FLOW_HOME is not set"; exit 1; }
	@for unit in $(PNR_UNITS); do \
	  test -f $(BUILD)/pnr/$$unit/results/asap7/$$unit/base/6_final.odb || { echo "pnr-report: $$unit has no layout"; exit 1; }; \
	  $(MAKE) -s -C $(BUILD)/pnr/$$unit -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	    DESIGN_NAME=$$unit WORK_HOME=$(abspath $(BUILD))/pnr/$$unit RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl \
	    RUN_LOG_NAME_STEM=6_corners run >/dev/null \
	    || { echo "pnr-report: $$unit: see logs/asap7/$$unit/base/6_corners.log"; exit 1; }; \
	done
	$(PYTHON) syn/pnr_report.py $(BUILD)/pnr $(PNR_UNITS)

# the gated clock of a layout with one clock gate after clock-tree synthesis, at both corners
pnr-clock-gate:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr-clock-gate: FLOW_HOME is not set"; exit 1; }
	@test -f $(BUILD)/pnr/$(UNIT)/results/asap7/$(UNIT)/base/$(or $(GATE_STAGE),6_final).odb || { echo "pnr-clock-gate: $(UNIT) has no $(or $(GATE_STAGE),6_final) stage"; exit 1; }
	$(MAKE) -s -C $(BUILD)/pnr/$(UNIT) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(UNIT) WORK_HOME=$(abspath $(BUILD))/pnr/$(UNIT) RUN_SCRIPT=$(CURDIR)/syn/pnr_clock_gate.tcl \
	  RUN_LOG_NAME_STEM=6_clock_gate run >/dev/null \
	  || { echo "pnr-clock-gate: $(UNIT): see logs/asap7/$(UNIT)/base/6_clock_gate.log"; exit 1; }
	@cat $(BUILD)/pnr/$(UNIT)/reports/asap7/$(UNIT)/base/6_clock_gate.rpt

# reset from an unknown state in Icarus on the platform's cell models, then the itc_tx unit cases in Verilator on
# cells built from the Liberty functions
gate:
	@case "$(GATE_FROM)" in synth|pnr) ;; *) echo "gate: GATE_FROM must be synth or pnr"; exit 1;; esac
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, run make $(GATE_FROM) UNIT=itc_tx first"; exit 1; }
	$(PYTHON) dv/gate/gate_reset.py --limit $(GATE_LIMIT) $(GATE_NETLIST) itc_tx $(BUILD)/gate/itc_tx
	ITC_GATE_NETLIST=$(abspath $(GATE_NETLIST)) ITC_BUILD_ROOT=$${ITC_BUILD_ROOT:-$(abspath $(BUILD))/gate} \
	  ITC_BUILD_JOBS=$${ITC_BUILD_JOBS:-2} $(PYTHON) -m pytest -q -rfEX -p no:cacheprovider dv/gate/test_tx_gate.py

gate-reset:
	@case "$(GATE_FROM)" in synth|pnr) ;; *) echo "gate-reset: GATE_FROM must be synth or pnr"; exit 1;; esac
	@test -f $(call gate_netlist,$(UNIT)) || { echo "gate-reset: run make $(GATE_FROM) UNIT=$(UNIT) first"; exit 1; }
	$(PYTHON) dv/gate/gate_reset.py --limit $(GATE_LIMIT) --inputs $(GATE_INPUTS) $(call gate_netlist,$(UNIT)) $(UNIT) \
	  $(BUILD)/gate/$(GATE_FROM)_$(UNIT)_$(GATE_INPUTS)

# top-level cases with one unit replaced by its netlist in every instance, by default the unit's own cases of
# dv/gate/gate_top.py on the synthesized netlist of the build folder NETLIST_BUILD
# GATE_FROM=pnr takes the routed netlist instead
GATE_FROM ?= synth
NETLIST_BUILD ?= $(BUILD)
GATE_CASES ?=
GATE_TOP_NETLIST = $(NETLIST_BUILD)/$(GATE_FROM)/$(UNIT)/results/asap7/$(UNIT)/base/$(if $(filter pnr,$(GATE_FROM)),6_final.v,1_2_yosys.v)

gate-top:
	@case "$(GATE_FROM)" in synth|pnr) ;; *) echo "gate-top: GATE_FROM is synth or pnr"; exit 1;; esac
	@test -f $(GATE_TOP_NETLIST) || { echo "gate-top: $(GATE_TOP_NETLIST) is missing, run make $(GATE_FROM) UNIT=$(UNIT) first"; exit 1; }
	ITC_BUILD_JOBS=$${ITC_BUILD_JOBS:-2} $(PYTHON) dv/gate/gate_top.py $(UNIT) $(GATE_TOP_NETLIST) \
	  $(abspath $(BUILD))/gate/top_$(UNIT)_$(GATE_FROM) $(GATE_CASES)

# random abort-and-restart sequences of test_abort_restart.py until ABORT_OPERATIONS operations have run, outside make test
ABORT_OPERATIONS ?= 200
ABORT_SEED ?= 1700

.PHONY: abort-soak

abort-soak:
	ITC_ABORT_OPERATIONS=$(ABORT_OPERATIONS) ITC_ABORT_SEED=$(ABORT_SEED) ITC_BUILD_ROOT=$${ITC_BUILD_ROOT:-$(abspath $(BUILD))} \
	  $(PYTHON) -m pytest -p no:cacheprovider -q -s -rfEX dv/tests/abort_soak.py

# 400 model packets with a 1,024-symbol preamble at the acquisition-target SNR, with every lost packet's decisions,
# outside make test because it takes about 10 CPU-minutes
LONG_PREAMBLE_PACKETS ?= 200

.PHONY: sfd-long-preamble

sfd-long-preamble:
	ITC_LONG_PREAMBLE_PACKETS=$(LONG_PREAMBLE_PACKETS) ITC_JOBS=$${ITC_JOBS:-2} \
	  $(PYTHON) -m pytest -p no:cacheprovider -q -s -rfEX dv/tests/sfd_long_preamble.py

# the sequence tolerance measurement at its full count on the model, one process per case, outside make test
# because it takes about 95 CPU-minutes

.PHONY: sts-tolerance sfd-noise

sts-tolerance:
	export ITC_TOLERANCE_FULL=1; \
	$(PYTHON) -m pytest -p no:cacheprovider -q --collect-only dv/tests/test_sts_tolerance.py | grep '::' \
	  | xargs -P $(TEST_JOBS) -I{} $(PYTHON) -m pytest -p no:cacheprovider -q -s -rfEX {}

# the start-of-frame noise run on the model at its full count per SNR, on ITC_JOBS processes, outside make test
SFD_NOISE_RECEIVES ?= 10000

sfd-noise:
	ITC_SFD_NOISE_RECEIVES=$(SFD_NOISE_RECEIVES) ITC_JOBS=$${ITC_JOBS:-$(TEST_JOBS)} \
	  $(PYTHON) -m pytest -p no:cacheprovider -q -s -rfEX dv/tests/test_sfd_noise.py
