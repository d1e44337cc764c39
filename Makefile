include tools/tools.mk
include tools/pnr.mk

BUILD := build
SIM_CACHE = $(BUILD)/sim_cache
UNITS := ptc host cal bg strm hdr pay csum stage mac stat rx replay
PRESENT_UNITS := $(foreach unit,$(UNITS),$(if $(wildcard rtl/$(unit)/$(unit).f),$(unit)))
MISSING_UNITS := $(filter-out $(PRESENT_UNITS),$(UNITS))
LIB_MODULES := stg_sync stg_reset_sync stg_fifo stg_afifo stg_ram_sp stg_counter64

SEEDS ?= 1 2
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600
MUTANT_TIMEOUT ?= 900

# A top-level run with full traffic takes about twice its simulator time in Verilator, and more
# beside other runs.
COVERAGE_TIMEOUT ?= 2400

# The compile of the top-level test sequence for coverage ran over 42 minutes of one core with
# the receive tests in, so a build may take 80 minutes before it counts as hung.
COVERAGE_BUILD_TIMEOUT ?= 4800

# A sub-make under make -j takes its jobs from the caller's jobserver, so -j is given only to a
# make run alone.
PARALLEL = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))
CI_STEPS := check-tools coverage formal test lint elab mutants

VERILATOR_LINT := verilator --lint-only --quiet -Wall lint/verilator.vlt
SLANG_LINT := slang -Werror --quiet
# Simulator runs are held to one core each, which the test runners of one make call, the mutant
# rows among them, claim through lock files in one folder.
CORE_LOCKS ?= $(abspath $(BUILD))/cores
export CORE_LOCKS
RUN_TESTS := python3 dv/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --core-locks $(CORE_LOCKS)
RTL_FILES := $(sort $(shell find rtl -name '*.sv'))
FORMAT := verible-verilog-format --flagfile=lint/verible.flags

.PHONY: ci lint test elab mutants formal coverage synth pnr regs versions check-tools clean
.PHONY: lint-format format lint-lib lint-units lint-full lint-reduced elab-full elab-reduced
.PHONY: lint-lib-macros lint-full-assert lint-full-synthesis lint-full-slang
.PHONY: lint-reduced-assert lint-reduced-synthesis lint-reduced-slang
.PHONY: full-design mutant-build mutant-test

# Every step runs even after one fails, and the target fails if any did. The steps run side by
# side on one budget of JOBS jobs, the one with the longest chain first and the mutant rows, many
# and short, last, so that they fill the cores to the end. Each step's output is printed in one
# piece when it ends.
ci:
	@$(MAKE) --no-print-directory -k $(PARALLEL) --output-sync=recurse $(addprefix ci-,$(CI_STEPS)) \
	  || { echo "make ci failed"; exit 1; }

ci-%:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $* || { echo "make $* failed after $$(( $$(date +%s) - start )) s"; exit 1; }; \
	echo "make $* passed in $$(( $$(date +%s) - start )) s"

# The parts run JOBS at a time, and every part runs even after one fails. The four Verilator
# runs of the whole design take most of the time, so they are listed first and the short unit
# and wrapper runs fill the gaps behind them.
lint:
	@$(MAKE) --no-print-directory -k $(PARALLEL) --output-sync=target \
	  lint-full lint-reduced lint-units lint-lib lint-format

# every rtl file as the formatter with the committed settings writes it; make format rewrites them
lint-format:
	@status=0; \
	for file in $(RTL_FILES); do \
	  $(FORMAT) --verify $$file > /dev/null 2>&1 || { echo "$$file differs from its formatted form"; status=1; }; \
	done; \
	exit $$status

format:
	@$(FORMAT) --inplace $(RTL_FILES)

# wrappers alone, in both memory builds
lint-lib: $(addprefix lint-lib-,$(LIB_MODULES)) lint-lib-macros

lint-lib-macros:
	@echo "lint stg_ram_sp with macros"
	@status=0; \
	$(VERILATOR_LINT) lint/verilator_assert.vlt +define+STG_ASAP7_MACROS -f rtl/stg_common.f \
	  -f rtl/stg_macros_sim.f --top-module stg_ram_sp -GWIDTH=42 -GDEPTH=8192 || status=1; \
	$(SLANG_LINT) +define+STG_ASAP7_MACROS -f rtl/stg_common.f -f rtl/stg_macros_sim.f \
	  --top stg_ram_sp -GWIDTH=42 -GDEPTH=8192 || status=1; \
	exit $$status

lint-lib-%:
	@echo "lint $*"
	@status=0; \
	$(VERILATOR_LINT) lint/verilator_assert.vlt -f rtl/stg_common.f --top-module $* || status=1; \
	$(VERILATOR_LINT) -DSYNTHESIS -f rtl/stg_common.f --top-module $* || status=1; \
	$(SLANG_LINT) -Wnonstandard-generate -f rtl/stg_common.f --top $* || status=1; \
	exit $$status

# each unit alone, JOBS at a time; a unit without its file list fails
lint-units:
	@$(MAKE) --no-print-directory -k $(PARALLEL) --output-sync=target $(addprefix lint-unit-,$(UNITS))

lint-unit-%:
	@if [ ! -f rtl/$*/$*.f ]; then echo "lint stg_$*: rtl/$*/$*.f missing"; exit 1; fi
	@echo "lint stg_$*"
	@status=0; \
	$(VERILATOR_LINT) lint/verilator_assert.vlt -f rtl/stg_common.f -f rtl/$*/$*.f \
	  --top-module stg_$* || status=1; \
	$(VERILATOR_LINT) -DSYNTHESIS -f rtl/stg_common.f -f rtl/$*/$*.f --top-module stg_$* || status=1; \
	$(SLANG_LINT) -f rtl/stg_common.f -f rtl/$*/$*.f --top stg_$* || status=1; \
	exit $$status

full-design:
	@if [ -n "$(MISSING_UNITS)" ] || [ ! -f rtl/stg_top.sv ]; then \
	  echo "full design incomplete, missing: $(strip $(foreach unit,$(MISSING_UNITS), rtl/$(unit)/$(unit).f)) $(if $(wildcard rtl/stg_top.sv),,rtl/stg_top.sv)"; \
	  exit 1; \
	fi

# each linter of the whole design is a part of its own, so that the long runs share the jobs
lint-full: lint-full-assert lint-full-synthesis lint-full-slang

lint-full-assert: full-design
	@echo "lint stg_top, full build, with assertions"
	@$(VERILATOR_LINT) lint/verilator_assert.vlt -f rtl/stg.f --top-module stg_top

lint-full-synthesis: full-design
	@echo "lint stg_top, full build, for synthesis"
	@$(VERILATOR_LINT) -DSYNTHESIS -f rtl/stg.f --top-module stg_top

lint-full-slang: full-design
	@echo "lint stg_top, full build, slang"
	@$(SLANG_LINT) -f rtl/stg.f --top stg_top

lint-reduced: lint-reduced-assert lint-reduced-synthesis lint-reduced-slang

lint-reduced-assert: full-design
	@echo "lint stg_top_reduced, with assertions"
	@$(VERILATOR_LINT) lint/verilator_assert.vlt -f rtl/stg.f syn/stg_top_reduced.sv \
	  --top-module stg_top_reduced

lint-reduced-synthesis: full-design
	@echo "lint stg_top_reduced, for synthesis"
	@$(VERILATOR_LINT) -DSYNTHESIS -f rtl/stg.f syn/stg_top_reduced.sv --top-module stg_top_reduced

lint-reduced-slang: full-design
	@echo "lint stg_top_reduced, slang"
	@$(SLANG_LINT) -f rtl/stg.f syn/stg_top_reduced.sv --top stg_top_reduced

test:
	@$(RUN_TESTS) --sim '$(SIM_CMD)' --seeds $(SEEDS) --out $(BUILD)/test \
	  --check 'regs_header=python3 sw/gen_regs.py --check' \
	  --check 'prbs_jump_table=python3 rtl/strm/gen_prbs_jump.py --check rtl/strm/stg_prbs_jump_table.sv'

# one test alone, for the mutant runs
mutant-build:
	@$(RUN_TESTS) --sim '$(SIM_CMD)' --build-only '$(SIM_BUILD_CMD)' --seeds $(SEEDS) \
	  --out $(BUILD)/mutant --known-failing /dev/null --only $(TEST)

mutant-test:
	@$(RUN_TESTS) --sim '$(SIM_CMD)' --seeds $(SEEDS) --out $(BUILD)/mutant \
	  --known-failing /dev/null --only $(TEST)

elab:
	@status=0; \
	for step in elab-full elab-reduced; do \
	  $(MAKE) --no-print-directory $$step || { echo "make $$step failed"; status=1; }; \
	done; \
	exit $$status

elab-full: full-design
	@mkdir -p $(BUILD)/elab
	@echo "elaboration check, stg_top"
	@$(call ELAB_CMD,stg_top,rtl/stg.f) > $(BUILD)/elab/stg_top.log 2>&1 \
	  || { cat $(BUILD)/elab/stg_top.log; exit 1; }

elab-reduced: full-design
	@mkdir -p $(BUILD)/elab
	@printf -- '-f rtl/stg.f\nsyn/stg_top_reduced.sv\n' > $(BUILD)/elab/reduced.f
	@echo "elaboration check, stg_top_reduced"
	@$(call ELAB_CMD,stg_top_reduced,$(BUILD)/elab/reduced.f) > $(BUILD)/elab/stg_top_reduced.log 2>&1 \
	  || { cat $(BUILD)/elab/stg_top_reduced.log; exit 1; }

# Under make ci the rows run one at a time, because every row's make would count on a job of its
# own, and the tests of a row take their extra jobs from the jobserver. The clean tree's runs share
# the cache of make test, so a testbench that make test has compiled is not compiled again.
mutants:
	@if [ ! -f dv/mutants/table.csv ]; then \
	  echo "mutants: dv/mutants/table.csv does not exist yet, so no mutant was run"; \
	else \
	  MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MUTANT_OUT=$(BUILD)/mutants JOBS=$(JOBS) \
	    MUTANT_JOBS=$(if $(PARALLEL),$(JOBS),1) MUTANT_SIM_CACHE=$(abspath $(SIM_CACHE)) \
	    bash dv/mutants/run.sh --active; \
	fi

synth: full-design
	@mkdir -p $(BUILD)/synth
	$(call SYNTH_CMD,stg_top,$(BUILD)/synth,syn/constraints.sdc,rtl/stg.f) > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -20 $(BUILD)/synth/synth.log; exit 1; }
	@cat $(BUILD)/synth/results.rpt

# line and branch coverage and the test plan's cover points in Verilator, from every unit testbench
# and the top-level runs of dv/coverage/top_runs
coverage:
	@python3 dv/coverage/run.py --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT) \
	  --build-timeout $(COVERAGE_BUILD_TIMEOUT) --seeds $(SEEDS) --out $(BUILD)/coverage

# reduced build through layout, equivalence and netlist simulation, outside the per-landing CI
pnr: full-design
	@status=0; \
	for step in pnr-synth pnr-layout pnr-equivalence pnr-reset-check pnr-top-test; do \
	  $(MAKE) --no-print-directory $$step || { echo "make $$step failed"; status=1; }; \
	done; \
	exit $$status

# proofs, their covers and simulation twins, JOBS at a time
formal:
	@SIM_CMD='$(SIM_CMD)' FORMAL_JOBS=$(JOBS) FORMAL_OUT=$(BUILD)/formal bash formal/run.sh

regs:
	python3 sw/gen_regs.py

check-tools:
	@status=0; \
	for tool in $(TOOL_COMMANDS) verilator verilator_coverage slang verible-verilog-format yosys sby tshark python3 shuf; do \
	  command -v $$tool >/dev/null || { echo "$$tool is not installed"; status=1; }; \
	done; \
	exit $$status

versions:
	@verilator --version; slang --version; verible-verilog-format --version | head -2; $(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)/test $(BUILD)/elab $(BUILD)/synth $(BUILD)/mutants $(BUILD)/mutant $(BUILD)/coverage $(BUILD)/pnr
