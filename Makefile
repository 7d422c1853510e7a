# Gorget-RAT build and checks

ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
NPROC := $(shell nproc)
JOBS ?= $(NPROC)
MUTANT_JOBS ?= $(shell echo $$(( $(NPROC) / 2 > 1 ? $(NPROC) / 2 : 1 )))
SEED ?= 1
TEST_TIMEOUT ?= 600
MUTANT_TIMEOUT ?= 300
FF_LIMIT := 14000

CHECK := $(ROOT)/scripts/grt_check.sh
SUMMARY := $(ROOT)/scripts/grt_summary.sh
SUBMAKE := $(MAKE) --no-print-directory -f $(ROOT)/Makefile
# Let make ci go on after a failed target, since the final count decides
SUMMARY_END := $(if $(CONTINUE),|| true)

# Tests of each testbench
TB_TESTS := random_int random_mix random_fp random_reset perf_int perf_redirect \
  dir_chain6 dir_redirect_retire dir_cross_move dir_fp_dry dir_reset dir_redirect_resume \
  dir_flush_resume dir_back_to_back dir_stall_departed dir_int_dry dir_split_withdraw \
  dir_checkpoint_reuse dir_branch_dense dir_split_payload \
  random_moves random_walk perf_walk dir_elim_saturate dir_elim_queue_full dir_move_forms \
  dir_elim_consumer dir_shared_root dir_elim_retire_release dir_walk_full dir_walk_nested \
  dir_walk_checkpoint dir_walk_flush dir_walk_empty random_nested
FREE_TESTS := random dry reset recover
MVELIM_TESTS := random saturate shared_root queue_full retire_mix

# Known issues, one check name per line with its reason
KNOWN_ISSUES :=

export KNOWN_ISSUES

# Builds
scalar_FILES := -f rtl/grt_scalar.f
small_FILES := -f rtl/grt_scalar.f +define+GRT_SMALL
checkers_FILES := -f rtl/grt_scalar.f -f rtl/grt_checkers.f
vector_FILES := -f rtl/grt_vector.f

# Tools
VERILATOR_LINT := verilator --lint-only -Wall --top-module grt_rename rtl/grt_lint.vlt
VERILATOR_SIM := verilator --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) rtl/grt_lint.vlt
YOSYS := env TMPDIR=/tmp yosys
# Allow casts that only change the width at full size, since they are no-ops in the small configuration.
SLANG_WAIVERS := -Wno-useless-cast
SLANG := slang --top grt_rename -Wextra -Werror $(SLANG_WAIVERS)

LINT_BUILDS := scalar small checkers
TEST_CHECKS := $(TB_TESTS:%=tb.%) $(FREE_TESTS:%=free.%) $(FREE_TESTS:%=free_small.%) \
  $(MVELIM_TESTS:%=mvelim.%)

.PHONY: all ci lint lint-vector test elab synth mutants clean
.PHONY: build-tb build-free build-free_small build-mvelim synth-run

all: ci

# Run every check and count the results
ci:
	@rm -rf build/results
	@$(SUBMAKE) CONTINUE=1 lint
	@$(SUBMAKE) CONTINUE=1 test
	@$(SUBMAKE) CONTINUE=1 elab
	@$(SUBMAKE) CONTINUE=1 synth
	@$(SUBMAKE) CONTINUE=1 mutants
	@echo
	@$(SUMMARY)

# Lint
lint:
	@rm -rf build/results/lint
	@$(SUBMAKE) -j$(JOBS) -Otarget $(LINT_BUILDS:%=lint-verilator.%) $(LINT_BUILDS:%=lint-slang.%)
	@$(SUMMARY) lint $(SUMMARY_END)

lint-vector:
	@rm -rf build/results/lint-vector
	@$(SUBMAKE) -j2 -Otarget lint-verilator.vector lint-slang.vector
	@$(SUMMARY) lint-vector $(SUMMARY_END)

lint-verilator.%:
	@$(CHECK) $(if $(filter vector,$*),lint-vector,lint) verilator.$* -- $(VERILATOR_LINT) $($*_FILES)

lint-slang.%:
	@$(CHECK) $(if $(filter vector,$*),lint-vector,lint) slang.$* -- $(SLANG) $($*_FILES)

# Testbench builds
# A failed build removes the binary, so every test of that testbench fails as not built.
build = mkdir -p build/$(1) build/logs; echo "BUILD  $(1)"; \
  $(VERILATOR_SIM) --top-module $(2) --Mdir build/$(1) -o $(2) $(3) > build/logs/build.$(1).log 2>&1 \
  || { rm -f build/$(1)/$(2); echo "FAIL   build of $(1), see build/logs/build.$(1).log"; }

build-tb:
	@$(call build,tb,grt_tb,-f rtl/grt_scalar.f -f rtl/grt_checkers.f -f dv/tb/tb.f)

build-free:
	@$(call build,free_tb,grt_free_tb,-f dv/unit/free.f)

build-free_small:
	@$(call build,free_tb_small,grt_free_tb,-GNumPhys=16 -GNumMapped=7 -f dv/unit/free.f)

build-mvelim:
	@$(call build,mvelim_tb,grt_mvelim_tb,-f dv/unit/mvelim.f)

# Tests
run_test = $(CHECK) test $(1) --expect '^PASS $(3) seed $(SEED)( |$$)' --timeout $(TEST_TIMEOUT) -- \
  $(2) +test=$(3) +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

test:
	@rm -rf build/results/test
	@$(SUBMAKE) -j$(JOBS) -Otarget $(TEST_CHECKS:%=test-%)
	@$(SUMMARY) test $(SUMMARY_END)

test-tb.%: build-tb
	@$(call run_test,tb.$*,build/tb/grt_tb,$*)

test-free.%: build-free
	@$(call run_test,free.$*,build/free_tb/grt_free_tb,$*)

test-free_small.%: build-free_small
	@$(call run_test,free_small.$*,build/free_tb_small/grt_free_tb,$*)

test-mvelim.%: build-mvelim
	@$(call run_test,mvelim.$*,build/mvelim_tb/grt_mvelim_tb,$*)

# Elaboration
elab:
	@rm -rf build/results/elab
	@$(SUBMAKE) -j2 -Otarget elab-scalar elab-small
	@$(SUMMARY) elab $(SUMMARY_END)

elab-%:
	@mkdir -p build/elab
	@$(CHECK) elab elab.$* -- $(YOSYS) -q -l build/elab/$*.log \
	  -p 'read_slang $($*_FILES) --top grt_rename; script syn/grt_elab.ys'
	@grep -q '^PASS' build/results/elab/elab.$* || { \
	  sed -n '/^== loops/,/^== end/p' build/elab/$*.log | grep -E '^(== |grt_rename/|Warning: |    wire )' | grep -v '^== end'; \
	  grep -E '^ERROR|error:' build/elab/$*.log; } | head -n 60 | sed 's/^/       /'

# Synthesis
synth:
	@rm -rf build/results/synth
	@$(CHECK) synth synth.scalar -- $(SUBMAKE) synth-run
	@grep -h '^flip-flop bits' build/logs/synth.scalar.log || echo "flip-flop bits: not found"
	@$(SUMMARY) synth $(SUMMARY_END)

# Sum every flip-flop cell type of the stat report and fail past the limit or on a word-level flop
synth-run:
	@mkdir -p build/synth
	@rm -f build/synth/grt_scalar_stat.txt
	$(YOSYS) -q -l build/synth/grt_scalar.log -p 'read_slang $(scalar_FILES) --top grt_rename; script syn/grt_synth.ys'
	@bits=$$(awk '/^=== grt_rename ===/ { top = 1 } \
	  top && $$2 ~ /^\$$_.*FF.*_$$/ { count += $$1 } \
	  top && $$2 ~ /^\$$([a-z]*dff|ff)/ { coarse = 1 } \
	  top && $$2 == "cells" { seen = 1 } \
	  END { if (seen && !coarse) print count + 0 }' build/synth/grt_scalar_stat.txt); \
	if [ -z "$$bits" ]; then echo "flip-flop bits: not parsed from build/synth/grt_scalar_stat.txt"; exit 1; fi; \
	echo "flip-flop bits: $$bits (limit $(FF_LIMIT))"; \
	[ "$$bits" -le $(FF_LIMIT) ]

# Deliberate test bugs
mutants:
	@rm -rf build/results/mutants
	@MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) $(ROOT)/scripts/grt_mutant_run.sh dv/mutants/mutants.tsv
	@$(SUMMARY) mutants $(SUMMARY_END)

clean:
	rm -rf build/logs build/results build/tb build/free_tb build/free_tb_small build/mvelim_tb build/elab build/synth build/mutants
