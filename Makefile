# Kaifeng-TM build and test targets
SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
# The tests run in a virtual environment of their own under the build folder,
# because the distribution's python3 may refuse pip installs
VENV ?= $(BUILD)/venv
PYTHON ?= $(VENV)/bin/python
PY_DEPS := $(filter $(VENV)/bin/python,$(PYTHON))
# Top-level tests run in parallel workers (pytest-xdist), each simulation
# on one core
PYTEST_JOBS ?= $(shell n=$$(( $(JOBS) / 2 )); echo $$(( n > 0 ? n : 1 )))
PYTEST_PAR := -n $(PYTEST_JOBS)

# Extra pytest options, such as -m "not long" to leave out the tests that run for minutes
PYTEST_ARGS ?=

RTL_F := rtl/kf_tm.f
TOP := kf_tm_top
UNITS := buf ddt adm stats

# C++ optimization of simulation builds; the mutant runs build at -O0,
# which compiles several times faster for their short tests.
SIM_OPT ?= -O1

VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -O2 \
	--x-assign unique --x-initial unique -j $(JOBS) \
	-CFLAGS "$(SIM_OPT)" -MAKEFLAGS "OPT_FAST=$(SIM_OPT) OPT_SLOW=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT)" \
	rtl/lint.vlt

.PHONY: all lint elab test unit top-sim coverage mutants formal model synth pnr gate venv clean

all: lint elab test

venv: $(VENV)/bin/python

$(VENV)/bin/python:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q --disable-pip-version-check scapy pytest pytest-xdist

# Lint: Verilator -Wall and slang on the shipped build, Verible format of every RTL file
lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top $(TOP)
	# useless-cast: casts that size a parameterized width to a fixed port
	# width are useless only at full size, so they stay.
	slang --top $(TOP) -f $(RTL_F) -Wextra -Wno-useless-cast -Werror
	status=0; for file in rtl/*/*.sv; do \
	  verible-verilog-format --verify $$file > /dev/null || { echo "not in Verible format: $$file"; status=1; }; \
	done; exit $$status

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# Unit testbenches
RTL_SRC := $(wildcard rtl/*/*.sv rtl/*/*.f) $(RTL_F)

define unit_rule
$(BUILD)/unit/$(1)/Vtb_$(1): $(RTL_SRC) $(wildcard dv/unit/$(1)/*)
	mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR_SIM) -f $(RTL_F) -f dv/unit/$(1)/files.f --top tb_$(1) -Mdir $(BUILD)/unit/$(1)/obj -o ../Vtb_$(1)
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

unit: $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/Vtb_$(u))
	set -e; for u in $(UNITS); do \
	  (cd $(BUILD)/unit/$$u && ./Vtb_$$u +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)); \
	done

# Top-level testbench, built where the test runner looks for it
$(BUILD)/top/obj/Vtb_top: $(RTL_SRC) $(wildcard dv/top/*.sv dv/top/*.f)
	mkdir -p $(BUILD)/top
	$(VERILATOR_SIM) -f $(RTL_F) -f dv/top/files.f --top tb_top -Mdir $(BUILD)/top/obj -o Vtb_top

top-sim: $(BUILD)/top/obj/Vtb_top

test: unit top-sim $(PY_DEPS)
	$(PYTHON) dv/tests/check_header.py
	KFTM_BUILD=$(abspath $(BUILD)/top) $(PYTHON) -m pytest -q -p no:cacheprovider $(PYTEST_PAR) $(PYTEST_ARGS) dv/tests

# The top-level tests again on a build with line and branch coverage
# The build comes first so the parallel test workers find it done
coverage: $(PY_DEPS)
	rm -rf $(BUILD)/cov/top/runs
	KFTM_COVERAGE=1 KFTM_BUILD=$(abspath $(BUILD)/cov/top) $(PYTHON) -c \
	  'import sys; sys.path.insert(0, "dv/top"); import kftm_sim; kftm_sim.build()'
	KFTM_COVERAGE=1 KFTM_BUILD=$(abspath $(BUILD)/cov/top) $(PYTHON) -m pytest -q -p no:cacheprovider $(PYTEST_PAR) dv/tests
	$(PYTHON) scripts/coverage.py --info $(BUILD)/cov/merged.info $(BUILD)/cov/top/runs

# Deliberate test bugs, each against the test named in its row
mutants: $(PY_DEPS)
	$(PYTHON) scripts/mutants.py run --seed $(SEED)

# Proofs at reduced sizes
formal:
	FORMAL_BUILD=$(abspath $(BUILD)/formal) bash dv/formal/run.sh

# Synthesis and timing on IHP SG13G2
synth: $(PY_DEPS)
	bash syn/synth.sh
	$(PYTHON) syn/report.py

# Layout of every unit on IHP SG13G2, then the gate-level checks, outside CI.
# The summary runs even when a unit's flow failed, so that every unit is listed.
pnr: $(PY_DEPS)
	bash syn/pnr.sh; status=$$?; $(PYTHON) syn/pnr_report.py && $(MAKE) gate && exit $$status

# Gate-level checks on the netlist of make synth
GATE_NETLIST ?= $(BUILD)/synth/results/ihp-sg13g2/kf_tm/base/1_2_yosys.v
gate: $(PY_DEPS)
	GATE_BUILD=$(abspath $(BUILD)/gate) GATE_JOBS=$(JOBS) PYTHON=$(PYTHON) bash dv/gate/run.sh $(GATE_NETLIST)

# Murphi models of the duplicate discard protocol, outside CI
model:
	bash dv/murphi/run.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)
