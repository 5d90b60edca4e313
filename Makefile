# Surabaya-HN home node

BUILD ?= small
OUT ?= build
SEED ?= 1
TESTS ?= dv/tests/tests.list

LINT_BUILDS := large small layout formal
TEST_BUILDS := large small

VERILATOR ?= verilator
VJOBS ?= 0
# Compile the unit testbenches without optimization, because most of their
# tests take seconds and a slower compile would cost more than it saves.
SIM_BASE_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                  --x-assign unique --x-initial unique -j $(VJOBS) \
                  -Irtl/include -Idv/include $(SIM_EXTRA_FLAGS)
SIM_FLAGS := $(SIM_BASE_FLAGS) -CFLAGS -O0
# Compile the top-level testbench at -O1, because its tests spend most of
# their time in the design's evaluation. dv/top/tb_cflags.mk keeps the file
# of the test coroutine at -O0, and every file is compiled on its own so
# that no other file shares that compile.
TOP_FLAGS := $(SIM_BASE_FLAGS) --output-groups 0 -MAKEFLAGS OPT_FAST=-O1
TOP_MAKEFILES := MAKEFILES=$(CURDIR)/dv/top/tb_cflags.mk
RTL_DEPS := $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f)

export TMPDIR := /tmp

.PHONY: all lint elab test test-build unit top clean model formal synth pnr mutants mutants-all mutants-equiv coverage

all: lint elab test

# ---------------------------------------------------------------- lint
lint:
	@$(MAKE) --no-print-directory -j $(words $(LINT_BUILDS)) -O $(addprefix lint-,$(LINT_BUILDS))
	@echo "lint: clean on $(LINT_BUILDS)"

# one build, all of them at once through make lint
lint-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall rtl/shn_lint.vlt -f rtl/shn_$*.f --top-module shn_top
	@echo "lint: slang $*"
	@slang -q -f rtl/shn_$*.f --top shn_top

# ---------------------------------------------------------------- elab
elab:
	@$(MAKE) --no-print-directory -j $(words $(TEST_BUILDS)) -O $(addprefix elab-,$(TEST_BUILDS))
	@echo "elab: no latch, loop, undriven or multiply driven net"

elab-%:
	@echo "elab: yosys $*"
	@mkdir -p $(OUT)/elab
	@BUILD=$* yosys -q -l $(OUT)/elab/$*.log -c syn/elab.tcl

# ---------------------------------------------------------------- simulation
# unit testbench: dv/unit/<unit>/tb_shn_<unit>.sv, built per build
$(OUT)/unit_%_$(BUILD)/Vtb: $(RTL_DEPS) $(wildcard dv/unit/*/*.sv dv/include/*.svh)
	@echo "build: unit $* ($(BUILD))"
	@$(VERILATOR) $(SIM_FLAGS) -f rtl/shn_$(BUILD).f $(wildcard dv/unit/$*/*.sv) \
	  --top-module tb_shn_$* -Mdir $(OUT)/unit_$*_$(BUILD) -o Vtb > $(OUT)/unit_$*_$(BUILD).build.log 2>&1 \
	  || { tail -40 $(OUT)/unit_$*_$(BUILD).build.log; exit 1; }

# top-level testbench, one binary per build, tests chosen by +TEST
$(OUT)/top_$(BUILD)/Vtb: $(RTL_DEPS) $(wildcard dv/top/*.sv dv/top/*.svh dv/top/*.mk dv/include/*.svh)
	@echo "build: top ($(BUILD))"
	@mkdir -p $(OUT)
	@$(TOP_MAKEFILES) $(VERILATOR) $(TOP_FLAGS) -f rtl/shn_$(BUILD).f -f dv/top/tb.f \
	  --top-module tb_shn_top -Mdir $(OUT)/top_$(BUILD) -o Vtb > $(OUT)/top_$(BUILD).build.log 2>&1 \
	  || { tail -40 $(OUT)/top_$(BUILD).build.log; exit 1; }

# top-level testbench with line and toggle coverage of the design
$(OUT)/cov_$(BUILD)/Vtb: $(RTL_DEPS) $(wildcard dv/top/*.sv dv/top/*.svh dv/top/*.mk dv/include/*.svh) dv/coverage/coverage.vlt
	@echo "build: top with coverage ($(BUILD))"
	@mkdir -p $(OUT)/cov_$(BUILD)
	@$(TOP_MAKEFILES) $(VERILATOR) $(TOP_FLAGS) --coverage-line --coverage-toggle dv/coverage/coverage.vlt \
	  -f rtl/shn_$(BUILD).f -f dv/top/tb.f \
	  --top-module tb_shn_top -Mdir $(OUT)/cov_$(BUILD) -o Vtb > $(OUT)/cov_$(BUILD).build.log 2>&1 \
	  || { tail -40 $(OUT)/cov_$(BUILD).build.log; exit 1; }

unit-%:
	@mkdir -p $(OUT)
	@$(MAKE) --no-print-directory $(OUT)/unit_$*_$(BUILD)/Vtb
	@$(OUT)/unit_$*_$(BUILD)/Vtb +verilator+seed+$(SEED) +verilator+rand+reset+2

top-build:
	@$(MAKE) --no-print-directory $(OUT)/top_$(BUILD)/Vtb

test:
	@bash scripts/run_tests.sh $(TESTS)

# Build the testbenches that make test with the same options needs, and run nothing
test-build:
	@BUILD_ONLY=1 bash scripts/run_tests.sh $(TESTS)

# Every mutant of the table, unit rows on their unit tests and top-level rows
# on their own tests and then the smoke list. MUTANT_UNITS picks units by
# file name, and MUTANT_JOBS=0 sizes the run by cores and free memory.
MUTANT_UNITS ?=
MUTANT_JOBS ?= 0
mutants:
	@python3 scripts/mutants.py run --smoke dv/mutants/smoke.list --jobs $(MUTANT_JOBS) \
	  --vjobs $(VJOBS) --out $(OUT)/mutants $(if $(strip $(MUTANT_UNITS)),--units $(MUTANT_UNITS))

mutants-all:
	@$(MAKE) --no-print-directory mutants MUTANT_UNITS=

# eqy proofs of the listed survivors, EQUIV_JOBS at a time
EQUIV_JOBS ?= 1
EQUIV_TIMEOUT ?= 3600
mutants-equiv:
	@python3 scripts/mutant_equiv.py --jobs $(EQUIV_JOBS) --timeout $(EQUIV_TIMEOUT) \
	  $$(sed 's/#.*//' dv/mutants/equivalent.list)

coverage:
	@bash scripts/run_coverage.sh

# ---------------------------------------------------------------- outside CI
model:
	@bash scripts/run_model.sh

formal:
	@bash scripts/run_formal.sh

synth:
	@bash scripts/run_synth.sh

pnr:
	@bash scripts/run_pnr.sh

clean:
	rm -rf $(OUT)
