# Gable-ECMP build and check targets

BUILDS      ?= large small
LINT_BUILDS ?= large small formal
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
SLANG       ?= slang

.PHONY: all lint lint-verilator lint-checkers lint-slang test test-unit test-top test-long measure alloc-replay coverage elab mutants mutant-proofs formal formal-commit formal-route-bound clean

all: lint test elab

lint: lint-verilator lint-slang lint-checkers

lint-verilator:
	@set -e; for build in $(LINT_BUILDS); do \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/gbl_waivers.vlt -f rtl/gbl_$$build.f \
	    --top-module gbl_top; \
	done

# The bound checkers, with the design, for connections to signals that do not
# exist; Verilator would otherwise create them as undriven wires
lint-checkers:
	@set -e; for build in $(LINT_BUILDS); do \
	  echo "lint: verilator checkers $$build"; \
	  $(VERILATOR) --lint-only -Wno-lint -Wno-style -Wwarn-IMPLICIT -Wwarn-PINNOTFOUND \
	    -f rtl/gbl_$$build.f -f rtl/gbl_chk.f --top-module gbl_top; \
	done

lint-slang:
	@set -e; for build in $(LINT_BUILDS); do \
	  echo "lint: slang $$build"; \
	  $(SLANG) -q -f rtl/gbl_$$build.f --top gbl_top; \
	done

# Unit and top-level simulations built with coverage, then the coverage check,
# which the runner counts as one more test in its closing count
test:
	python3 dv/run_tests.py --jobs $(JOBS) --coverage-check

test-unit:
	python3 dv/run_tests.py --jobs $(JOBS) $(foreach unit,$(notdir $(wildcard dv/unit/*)),--bench $(unit))

test-top:
	python3 dv/run_tests.py --jobs $(JOBS) --bench top

# Runs of a minute or more each, outside CI
test-long:
	python3 dv/run_tests.py --jobs $(JOBS) --lists 'long.list' --out build/long \
	  --timeout 10800

# Long loads that measure the requirements' figures, outside CI
measure:
	python3 dv/run_tests.py --jobs $(JOBS) --bench top --lists 'measure*.list' --out build/measure \
	  --timeout 10800

# Allocation traces of the measure loads, replayed under the placement rules
# of dv/scripts/alloc_replay.py at full size and with node banks at 70 %, and
# the same with every node bank one eighth over its depth. A
# load that refuses adds fails its run, and the replay still runs on its trace.
alloc-replay:
	-python3 dv/run_tests.py --jobs $(JOBS) --bench top --lists 'trace.list' --out build/trace \
	  --timeout 10800
	python3 dv/scripts/alloc_replay.py build/trace/large_measure_bits \
	  --log build/trace/logs/top_large_measure_bits.log
	python3 dv/scripts/alloc_replay.py build/trace/large_measure_bits \
	  --log build/trace/logs/top_large_measure_bits.log --scale 0.7
	python3 dv/scripts/alloc_replay.py build/trace/large_measure_bits \
	  --log build/trace/logs/top_large_measure_bits.log --above
	python3 dv/scripts/alloc_replay.py build/trace/large_measure_bits \
	  --log build/trace/logs/top_large_measure_bits.log --above --scale 0.7

# The test stage measures and checks coverage itself
coverage: test

mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS)

# Every equivalence proof of dv/mutants/equivalence, the long ones included
mutant-proofs:
	@status=0; for proof in dv/mutants/equivalence/m*.py; do \
	  python3 $$proof --out build/mutants/equivalence || status=1; \
	done; exit $$status

# Proofs of the formal build. A bmc task is bounded at the depth its .sby file
# states; every other task listed holds without a depth limit, by k-induction
# or, where the .sby file names abc pdr, by property-directed reachability.
# The group unit's bounded bmc and scan tasks, the route commit task, the
# engine commit reach tasks and the other cover tasks are run by hand. A task in
# FORMAL_KNOWN fails as the README's known issues say and does not fail the
# target, but one that passes there does.
FORMAL_TASKS ?= gbl_lookup_order:pipe gbl_lookup_order:order gbl_admit_order:prove \
	gbl_port_grant:prove gbl_port_grant:prove_early gbl_cmd_bound:prove gbl_long_prefix_bound:prove \
	gbl_group_keep:keep gbl_group_keep:aging \
	gbl_group_bound:remove gbl_group_bound:add gbl_group_bound:swap gbl_group_bound:fill \
	gbl_group_bound:scan gbl_group_quota_bound:prove gbl_group_quota_bound:paused \
	gbl_group_quota_bound:zero gbl_group_engine_bound:remove gbl_group_engine_bound:add \
	gbl_group_engine_bound:weight gbl_group_engine_bound:create gbl_group_engine_bound:delete \
	gbl_group_engine_bound:swap \
	gbl_alloc_pool:node gbl_alloc_pool:result gbl_alloc_pool:node_reach gbl_alloc_pool:result_reach \
	gbl_walk_commit:prove
FORMAL_KNOWN ?=

formal:
	@mkdir -p build/formal/sby
	@status=0; for task in $(FORMAL_TASKS) $(FORMAL_KNOWN); do \
	  proof=$${task%%:*}; mode=$${task##*:}; \
	  case " $(FORMAL_KNOWN) " in *" $$task "*) known=1 ;; *) known=0 ;; esac; \
	  if (cd formal && sby -f -d ../build/formal/sby/$${proof}_$$mode $$proof.sby $$mode \
	      > ../build/formal/sby/$${proof}_$$mode.log 2>&1); then \
	    if [ $$known = 1 ]; then echo "formal: $$proof $$mode passed but is listed as failing"; status=1; \
	    else echo "formal: $$proof $$mode passed"; fi; \
	  elif [ $$known = 1 ] && grep -q "DONE (FAIL" build/formal/sby/$${proof}_$$mode.log; then \
	    echo "formal: $$proof $$mode failed as listed in the known issues"; \
	  else \
	    echo "formal: $$proof $$mode failed, see build/formal/sby/$${proof}_$$mode.log"; status=1; \
	  fi; \
	done; exit $$status

# The engine commit check takes over half an hour, too long for CI
FORMAL_COMMIT_TASKS ?= gbl_engine_commit:bmc gbl_walk_commit:cover

formal-commit:
	$(MAKE) formal FORMAL_TASKS="$(FORMAL_COMMIT_TASKS)" FORMAL_KNOWN=

# Route command bounds by property-directed reachability, outside CI because
# the proof has not finished (see the known issues); a time-out fails it
ROUTE_BOUND_TIMEOUT ?= 3600

formal-route-bound:
	@mkdir -p build/formal/sby
	cd formal && timeout $(ROUTE_BOUND_TIMEOUT) sby -f -d ../build/formal/sby/gbl_route_bound_pdr \
	  gbl_route_bound.sby pdr > ../build/formal/sby/gbl_route_bound_pdr.log 2>&1 \
	  || { echo "formal: gbl_route_bound pdr failed, see build/formal/sby/gbl_route_bound_pdr.log"; exit 1; }
	@echo "formal: gbl_route_bound pdr passed"

clean:
	rm -rf build

include tools/tools.mk
