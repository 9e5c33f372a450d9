# ============================================================================
# Makefile : lint, elab, test and mutants
# ============================================================================

include tools/tools.mk

BUILDS     := default s256_q4_d4k s256_q2_d4k s256_q1_d4k s2k_q8_d16k s256_q4_d4k_rf
TEST_LISTS ?= $(wildcard dv/*/tests.list)
JOBS       ?= $(shell nproc)
ONLY       ?=

VERILATOR_LINT := verilator --lint-only -Wall -Wno-DECLFILENAME --top-module etm_top
SLANG_LINT     := slang --top etm_top -Wextra --error-limit=50

.PHONY: all check lint elab test mutants clean

all: check

# The test command of the README and of continuous integration
check: lint elab test mutants formal coverage

# Lint of every build point
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  $(VERILATOR_LINT) rtl/lint_waivers.vlt -f rtl/build/$$b.f -f rtl/etm.f; \
	  $(SLANG_LINT) -f rtl/build/$$b.f -f rtl/etm.f; \
	done

# Synthesis reads the whole design: no latch, loop, undriven or multi-driven net
elab:
	@set -e; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(ELAB_LINT) --top etm_top -f rtl/build/$$b.f -f rtl/etm.f; \
	done

# Self-checking unit and top-level tests. WRITE_TIMES=dv/test_times.list
# refreshes the CPU times that order the run.
test:
	python3 dv/run_tests.py $(TEST_LISTS) --jobs $(JOBS) --out build/test $(if $(ONLY),--only '$(ONLY)') \
	  $(if $(WRITE_TIMES),--write-times $(WRITE_TIMES))

mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) $(if $(ROWS),--rows '$(ROWS)')

clean:
	rm -rf build

# ============================================================================
# Formal proofs and coverage
# ============================================================================
.PHONY: formal coverage

# SymbiYosys proofs of the free list, queue order and wheel at small sizes
formal:
	python3 dv/formal/run_formal.py --out build/fv/formal

# Line and branch coverage of the RTL from the tests of dv/coverage/subset.list
# under Verilator at the default build, failing below 90%, and the test plan's
# cover points summed over the top-level logs of the last make test
coverage:
	python3 dv/coverage/run_coverage.py --jobs $(JOBS) --out build/fv/coverage \
	  --test-logs build/test

# ============================================================================
# Gate-level simulation
# ============================================================================
.PHONY: gate

GATE_BUILD   := s256_q4_d4k
GATE_NETLIST := build/synth/$(GATE_BUILD)/etm_top/etm_top.v
GATE_CELLS    = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_SOURCES := $(wildcard rtl/*.v rtl/include/*.vh rtl/*.f rtl/build/$(GATE_BUILD).f) syn/etm.sdc \
                tools/synth.tcl

# The synthesized etm_top in one top-level test beside the RTL, and from X
gate: $(GATE_NETLIST)
	python3 dv/gate/run_gate.py --build $(GATE_BUILD) --netlist $(GATE_NETLIST) \
	  --out build/gate $(GATE_CELLS)

$(GATE_NETLIST): $(GATE_SOURCES)
	$(MAKE) --no-print-directory synth-one SYNTH_ONE_TOP=etm_top SYNTH_ONE_BUILD=$(GATE_BUILD)
