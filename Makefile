# Marsala-DSP build, lint and test targets

SHELL := /bin/bash
BUILDS := large small
JOBS ?= $(shell nproc)
BUILD_DIR ?= build
TEST ?=
export TMPDIR := /tmp

.PHONY: all test sim regress lint elab formal mutants accuracy penalty acquisition synth clean gate pnr coverage

all: lint elab formal test

# Share one object cache between the testbench builds and the mutant copies
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
ALL_LISTS := --list dv/tests.list --list dv/long_tests.list

# Run the CI tier with coverage, then report RTL line, branch and cover point coverage
test:
	$(call coverage_run,)

# Run the tests named in TEST, from either list
sim:
	@[ -n "$(TEST)" ] || { echo "name the tests with TEST=\"name ...\""; exit 1; }
	dv/run_tests.sh --build-dir $(BUILD_DIR) --jobs $(JOBS) $(ALL_LISTS) $(TEST)

# Run the tests named in TEST, or the CI tier, as make test does
coverage:
	$(call coverage_run,$(if $(TEST),$(ALL_LISTS) $(TEST)))

# Coverage builds share the folders of make sim, because a mutant copy finds the objects of
# make test in ccache only at the same depth. Old runs are cleared so that the report reads this one.
define coverage_run
	rm -rf $(BUILD_DIR)/*/run; \
	dv/run_tests.sh --coverage --build-dir $(BUILD_DIR) --jobs $(JOBS) $(1); rc=$$?; \
	$${PYTHON:-python3} dv/coverage/report.py --build-dir $(BUILD_DIR) || rc=1; \
	exit $$rc
endef

# Run every test of both lists
regress:
	dv/run_tests.sh --build-dir $(BUILD_DIR) --jobs $(JOBS) $(ALL_LISTS)

# Lint each shipped build with Verilator and slang, the builds side by side
lint:
	@mkdir -p $(BUILD_DIR)/lint; pids=""; for b in $(BUILDS); do \
	  echo "lint of the $$b build started"; \
	  ( verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/msl_$$b.f --top-module msl_top && \
	    slang -f rtl/msl_$$b.f --top msl_top -Wextra -Werror ) >$(BUILD_DIR)/lint/$$b.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; rc=0; for p in $$pids; do wait $$p || rc=1; done; \
	for b in $(BUILDS); do echo "== lint, $$b build"; tail -5 $(BUILD_DIR)/lint/$$b.log; done; \
	exit $$rc

# Elaborate each shipped build in Yosys and check the netlist, the builds side by side
elab:
	@mkdir -p $(BUILD_DIR)/elab; pids=""; for b in $(BUILDS); do \
	  echo "yosys elaboration of the $$b build started"; \
	  MSL_FLIST=rtl/msl_$$b.f yosys -q -l $(BUILD_DIR)/elab/$$b.log -c syn/elab.tcl \
	    >$(BUILD_DIR)/elab/$$b.out 2>&1 & \
	  pids="$$pids $$!"; \
	done; rc=0; for p in $$pids; do wait $$p || rc=1; done; \
	for b in $(BUILDS); do echo "== elaboration, $$b build"; tail -5 $(BUILD_DIR)/elab/$$b.out; done; \
	exit $$rc

# Run the SymbiYosys proofs, each in every build that its tasks name
FORMAL_JOBS := ctrl/msl_seq ctrl/msl_regs ctrl/msl_commit ctrl/msl_chain ctrl/msl_progress demap/msl_demap
formal:
	@set -e; for j in $(FORMAL_JOBS); do \
	  n=$${j#*/}; d=dv/units/$${j%/*}/formal; \
	  tasks=$$(cd $$d && sby --dumptasks $$n.sby); \
	  [ -n "$$tasks" ] || { echo "no build task in $$d/$$n.sby"; exit 1; }; \
	  for t in $$tasks; do \
	    echo "sby $$n, $$t build"; \
	    (cd $$d && sby -f -d $(abspath $(BUILD_DIR))/formal/$${n}_$$t $$n.sby $$t | tail -2); \
	    grep -q 'DONE (PASS' $(BUILD_DIR)/formal/$${n}_$$t/logfile.txt; \
	  done; \
	done

# Apply each mutant of dv/mutants/mutants.tsv to a copy and run its test, JOBS shared by the copies
MUTANT_PARALLEL ?= $(shell echo $$(( $(JOBS) > 4 ? $(JOBS) / 2 : 2 )))
# With test or coverage in the same command the mutants wait for it, and its passing runs are the
# baselines. The copies build with coverage as make test does, so that they find its objects in ccache.
mutants: $(filter test coverage,$(MAKECMDGOALS))
	MUTANT_DIR=$(abspath $(BUILD_DIR))/mutants JOBS=$(JOBS) MUTANT_PARALLEL=$(MUTANT_PARALLEL) \
	  MUTANT_BASELINE=$(if $(filter test coverage,$(MAKECMDGOALS)),$(abspath $(BUILD_DIR))) \
	  TEST_COVERAGE=1 dv/mutants/run.sh $(MUTANTS)

# Measure the fixed-point receiver model against its floating-point twin in both builds
accuracy:
	@mkdir -p $(BUILD_DIR)/accuracy; set -e; \
	gcc -O2 -ffunction-sections -fdata-sections -Wl,--gc-sections -DMSL_ACCURACY_MAIN \
	  -Idv/model -Idv/channel -I$$(verilator --getenv VERILATOR_ROOT)/include/vltstd \
	  dv/units/model_rx/test_rx_accuracy.c dv/model/*.c dv/channel/msl_channel.c -lm \
	  -o $(BUILD_DIR)/accuracy/rx_accuracy; \
	pids=""; for p in 128 64; do \
	  echo "accuracy sweep of P = $$p started, $${SUPERFRAMES:-40} superframes per point"; \
	  ( set -o pipefail; $(BUILD_DIR)/accuracy/rx_accuracy $$p $${SUPERFRAMES:-40} $${WARMUP:-8192} $${DRAW:-0} 2>&1 | \
	    tee $(BUILD_DIR)/accuracy/p$$p.log ) & \
	  pids="$$pids $$!"; \
	done; rc=0; for p in $$pids; do wait $$p || rc=1; done; \
	cat $(BUILD_DIR)/accuracy/p128.log $(BUILD_DIR)/accuracy/p64.log >$(BUILD_DIR)/accuracy/sweep.log; \
	$${PYTHON:-python3} dv/units/model_rx/ber_theory.py --log $(BUILD_DIR)/accuracy/sweep.log || rc=1; \
	echo "whole chain from the ADC against its floating-point twin, $(PENALTY_JOBS) curves at a time"; \
	$(PENALTY_BUILD) -o $(BUILD_DIR)/accuracy/penalty && \
	$${PYTHON:-python3} dv/units/penalty/penalty.py --mode accuracy --binary $(BUILD_DIR)/accuracy/penalty \
	  --out $(BUILD_DIR)/accuracy/chain --jobs $(PENALTY_JOBS) || rc=1; \
	exit $$rc

# Measure the penalty of the chained receiver model against AWGN theory, one ideal stage at a time
PENALTY_JOBS ?= 3
PENALTY_BUILD = gcc -O2 -ffunction-sections -fdata-sections -Wl,--gc-sections \
	  -Idv/model -Idv/channel -Isw/include -I$$(verilator --getenv VERILATOR_ROOT)/include/vltstd \
	  dv/units/penalty/test_penalty.c dv/model/*.c dv/channel/msl_channel.c -lm
penalty:
	@mkdir -p $(BUILD_DIR)/penalty; set -e; \
	$(PENALTY_BUILD) -o $(BUILD_DIR)/penalty/penalty; \
	$${PYTHON:-python3} dv/units/penalty/penalty.py --binary $(BUILD_DIR)/penalty/penalty \
	  --out $(BUILD_DIR)/penalty --jobs $(PENALTY_JOBS) $(PENALTY_ARGS)

# Measure cold start and relock of the chained model in both builds, then the spread over channel draws
acquisition:
	@mkdir -p $(BUILD_DIR)/acquisition; set -e; \
	gcc -O2 -ffunction-sections -fdata-sections -Wl,--gc-sections -DMSL_ACQUIRE_MAIN \
	  -Idv/model -Idv/channel -Isw/include -I$$(verilator --getenv VERILATOR_ROOT)/include/vltstd \
	  dv/units/acquire/test_acquire.c dv/model/*.c dv/channel/msl_channel.c -lm \
	  -o $(BUILD_DIR)/acquisition/acquire; \
	echo "interpolator against an ideal fractional delay started"; \
	interp_rc=0; $(BUILD_DIR)/acquisition/acquire 32 interp >$(BUILD_DIR)/acquisition/interp.log 2>&1 || interp_rc=1; \
	pids=""; for p in 128 64; do \
	  args="draws=$${DRAWS:-8} $${ACQ_ARGS} $$(printenv ACQ_ARGS_$$p || true)"; \
	  echo "acquisition runs of P = $$p started with $$args"; \
	  log=$(BUILD_DIR)/acquisition/p$$p.log; rm -f $$log; \
	  ( rc=0; for s in sweep relock loops spread; do \
	      ( set -o pipefail; $(BUILD_DIR)/acquisition/acquire $$p $$s $$args 2>&1 | tee -a $$log | \
	        { grep --line-buffered -E '^(cold|signal|timing|clock|drift|slips|exchanged|draw|pass|FAIL)' || true; } | \
	        sed -u "s/^/[P = $$p] /" ) || rc=1; \
	    done; exit $$rc ) & \
	  pids="$$pids $$!"; \
	done; rc=0; for p in $$pids; do wait $$p || rc=1; done; \
	echo "| Build | Case | Offset | Symbols to first valid LLR | Relock symbols | BER after lock | Pull-in symbols | NCO jitter (sample rms) | Applied phase jitter (sample rms) | Model time |"; \
	echo "|---|---|---|---|---|---|---|---|---|---|"; \
	grep -h '^ROW' $(BUILD_DIR)/acquisition/p128.log $(BUILD_DIR)/acquisition/p64.log | sed 's/^ROW //'; \
	echo; \
	echo "| Build | Offset | Draws | Fastest cold start | Slowest cold start | Slowest pull-in | Worst BER after lock | Worst NCO jitter | Worst applied phase jitter |"; \
	echo "|---|---|---|---|---|---|---|---|---|"; \
	grep -h '^SPREAD' $(BUILD_DIR)/acquisition/p128.log $(BUILD_DIR)/acquisition/p64.log | sed 's/^SPREAD //'; \
	echo; grep -E '^(INTERP|pass|FAIL)' $(BUILD_DIR)/acquisition/interp.log || interp_rc=1; \
	[ $$interp_rc -eq 0 ] && exit $$rc || exit 1

# Synthesize each unique module of the shipped builds on ASAP7 and time it at the slow corner,
# lanes first, each parent with the extracted timing models of its lanes
SYNTH_JOBS ?= 2
SYNTH_TOP ?= msl_top
SYNTH_BUILDS ?= $(BUILDS)
SYNTH_FLAGS ?=
synth:
	python3 syn/synth.py --out $(BUILD_DIR)/synth --jobs $(SYNTH_JOBS) --top $(SYNTH_TOP) $(SYNTH_FLAGS) \
	  $(SYNTH_BUILDS)

clean:
	rm -rf $(BUILD_DIR)

# Synthesize unit netlists at P = 32, take each through reset from X in Icarus, and run
# top_e2e_p32 in Verilator with the GATE_TOP netlists in place of their RTL
GATE_UNITS ?= ctrl frame
GATE_TOP ?= ctrl

# Compile the gate-level tb_top with few jobs, because each job can take several GB
GATE_JOBS ?= 2
GATE_FLAGS ?=
gate:
	$${PYTHON:-python3} dv/gate/gate.py $(GATE_UNITS) --top $(GATE_TOP) --out $(BUILD_DIR)/gate \
	  --jobs $(GATE_JOBS) $(GATE_FLAGS)

# Lay out the modules of syn/pnr/blocks.list with the OpenROAD flow, PNR_JOBS at a time, then
# tabulate them. Each layout takes up to about 8 GB, so the jobs are also limited by memory.
PNR_CORES ?= 2
PNR_MEMORY_JOBS := $(shell awk '/MemTotal/ {print int($$2 / 8000000)}' /proc/meminfo)
PNR_JOBS ?= $(shell n=$$(( $(JOBS) / $(PNR_CORES) )); m=$(PNR_MEMORY_JOBS); \
  n=$$(( n < m ? n : m )); echo $$(( n > 0 ? n : 1 )))
PNR_TIME_LIMIT ?= 14400
PNR_BLOCKS ?= $(shell awk '!/^\#/ && NF {print $$1}' syn/pnr/blocks.list)
pnr:
	@[ -d "$(FLOW_HOME)" ] || { echo "set FLOW_HOME to the flow directory of OpenROAD-flow-scripts"; exit 1; }; \
	mkdir -p $(BUILD_DIR)/pnr; rc=0; \
	echo "laying out $(words $(PNR_BLOCKS)) modules, $(PNR_JOBS) at a time with $(PNR_CORES) threads each"; \
	printf '%s\n' $(PNR_BLOCKS) | xargs -P $(PNR_JOBS) -I{} \
	  syn/pnr/layout.sh {} $(abspath $(BUILD_DIR))/pnr $(PNR_CORES) $(PNR_TIME_LIMIT) || rc=1; \
	python3 syn/pnr/report.py --work $(BUILD_DIR)/pnr --synth $(BUILD_DIR)/synth/modules.json $(PNR_BLOCKS) || rc=1; \
	exit $$rc

