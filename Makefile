# Gorget-RAT build and checks

ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
NPROC := $(shell nproc)
JOBS ?= $(NPROC)
MUTANT_JOBS ?= $(JOBS)
# Empty runs every test on its own fixed seed
SEED ?=
# The longest vector trace replay took 595 s beside the rest of the test stage on 8 cores
TEST_TIMEOUT ?= 1200
MUTANT_TIMEOUT ?= 300
REPLAY_MIN := 5.7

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
  dir_walk_checkpoint dir_walk_flush dir_walk_empty random_nested \
  dir_elim_move_release dir_elim_double_move dir_elim_table_full dir_elim_table_recover \
  dir_restore_repeat dir_restore_walk dir_split_checkpoint
# Tests of the vector build, every scalar test and the vector-heavy stream
TBV_TESTS := $(TB_TESTS) random_vector
FREE_TESTS := random dry reset recover
MVELIM_TESTS := random saturate shared_root queue_full retire_mix table_takes table_full
BUSY_TESTS := random wakeup_alloc bypass reset
WAKE_TESTS := random divider delay_squash reset load
# Tests of the wakeup and load units in the scheduler's vector build
WAKEV_TESTS := random vector
# Issue queue tests, each on the build of its queue kind
IQ_TESTS := random random_mem random_fp reset load_timing random_vec random_vmem
FORMAL_SIM_TESTS := random
SCHED_FORMAL_SIM_TESTS := random
# Tests of the issue scheduler's testbench
SCHED_TESTS := dir_alu_chain dir_mul_alu_wb dir_f2i_wb3 dir_div_notice dir_load_hit dir_miss_tree dir_pointer_miss \
  dir_retry dir_fill_status dir_shared_fill dir_redirect_shadow dir_flush_delay dir_full_queue dir_five_loads \
  dir_arrival_cancel dir_reset_dispatch random_mix random_knobs random_load random_squash random_full random_fp random_reset \
  perf_issue perf_wide perf_chain perf_load
# Tests of the scheduler's cover points
SCHED_TESTS += dir_queues_full
# Tests of the scheduler's vector build, every scalar test and the vector tests
SCHEDV_TESTS := $(SCHED_TESTS) random_vector dir_vector_notice random_vector_squash dir_vector_indexed_store

# Known issues, one check name per line with its reason
KNOWN_ISSUES :=

export KNOWN_ISSUES

# Builds
scalar_FILES := -f rtl/grt_scalar.f
small_FILES := -f rtl/grt_scalar.f +define+GRT_SMALL
checkers_FILES := -f rtl/grt_scalar.f -f rtl/grt_checkers.f
vector_FILES := -f rtl/grt_vector.f
sched_FILES := -f rtl/sched/grt_sched.f
sched_checkers_FILES := -f rtl/sched/grt_sched.f -f rtl/sched/grt_sched_checkers.f
sched_vector_FILES := -f rtl/sched/grt_sched_vector.f
sched_vector_checkers_FILES := -f rtl/sched/grt_sched_vector.f -f rtl/sched/grt_sched_checkers.f

# Top of each build, the rename block unless named here
sched_TOP := grt_sched
sched_checkers_TOP := grt_sched
sched_vector_TOP := grt_sched
sched_vector_checkers_TOP := grt_sched
build_top = $(or $($(1)_TOP),grt_rename)

# Lint waivers of the scheduler builds
# The scheduler package's class tables give unique case statements a default for the unused
# encodings of the 4-bit class, which slang counts as redundant.
sched_VLT := rtl/sched/grt_sched_lint.vlt
sched_checkers_VLT := $(sched_VLT)
sched_vector_VLT := $(sched_VLT)
sched_vector_checkers_VLT := $(sched_VLT)
sched_SLANG_WAIVERS := -Wno-case-redundant-default
sched_checkers_SLANG_WAIVERS := $(sched_SLANG_WAIVERS)
sched_vector_SLANG_WAIVERS := $(sched_SLANG_WAIVERS)
sched_vector_checkers_SLANG_WAIVERS := $(sched_SLANG_WAIVERS)

# Elaboration script of each build
sched_ELAB := syn/grt_sched_elab.ys
sched_vector_ELAB := $(sched_ELAB)
# The arrival check of the vector build unrolls to more loop steps than the front end's default
# limit of 4000, so the limit is raised for that build.
sched_vector_ELAB_FLAGS := --unroll-limit=16000

# A space, for joining words
empty :=
space := $(empty) $(empty)

# Tools
VERILATOR_LINT := verilator --lint-only -Wall rtl/grt_lint.vlt
VERILATOR_SIM := verilator --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) rtl/grt_lint.vlt
YOSYS := env TMPDIR=/tmp yosys
# Allow casts that only change the width at full size, since they are no-ops in the small configuration.
SLANG_WAIVERS := -Wno-useless-cast
SLANG := slang -Wextra -Werror $(SLANG_WAIVERS)

LINT_BUILDS := scalar small checkers vector sched sched_checkers sched_vector sched_vector_checkers
TEST_CHECKS := $(TB_TESTS:%=tb.%) $(TBV_TESTS:%=tbv.%) $(FREE_TESTS:%=free.%) $(FREE_TESTS:%=free_small.%) \
  $(MVELIM_TESTS:%=mvelim.%) $(BUSY_TESTS:%=busy.%) $(WAKE_TESTS:%=wake.%) $(FORMAL_SIM_TESTS:%=formal_sim.%) \
  $(WAKEV_TESTS:%=wakev.%) $(IQ_TESTS:%=iq.%) $(SCHED_TESTS:%=sched.%) $(SCHEDV_TESTS:%=schedv.%) \
  $(SCHED_FORMAL_SIM_TESTS:%=sched_formal_sim.%)

# Replay of every program's trace, expanded late so that CASES_INT and CASES_FP can be set anywhere
REPLAY_CHECKS = $(foreach case,$(CASES_INT) $(CASES_FP),replay.$(case) replay_perf.$(case)) replay_perf.int

# Scheduler replay of every integer and FP program, and its throughput on each
SCHED_REPLAY_CHECKS = $(foreach case,$(CASES_INT) $(CASES_FP),sched_replay.$(case) sched_replay_perf.$(case))

# Scheduler replay of every vector program in the scheduler's vector build
SCHEDV_REPLAY_CHECKS = $(CASES_VEC:%=schedv_replay.%)
# Pairing of the rename block with the scheduler: a random stream and every integer and FP program
PAIR_TESTS := random random_full
PAIR_CHECKS = $(PAIR_TESTS:%=pair.%) $(foreach case,$(CASES_INT) $(CASES_FP),pair.$(case))
# The same in the vector builds of both blocks, with every vector program as well
PAIRV_CHECKS = $(PAIR_TESTS:%=pairv.%) $(foreach case,$(CASES_INT) $(CASES_FP) $(CASES_VEC),pairv.$(case))

# Replay in the vector build of every program, which fails as replayv.none while CASES_VEC is empty
REPLAYV_CHECKS = $(if $(strip $(CASES_VEC)),,replayv.none) $(foreach case,$(CASES_INT) $(CASES_FP) $(CASES_VEC),replayv.$(case))

.PHONY: all ci lint test elab synth mutants coverage formal formal-deep formal-sched clean
.PHONY: pnr pnr-sched pnr-sched-units pnr-build pnr-run pnr-cells pnr-check gls gls-reset gls-test build-gls gls-bug build-gls-bug
.PHONY: gls-sched gls-sched-reset gls-sched-test build-gls-sched gls-sched-bug build-gls-sched-bug
.PHONY: area area-report area-sched area-unit area-unit-run
.PHONY: model
.PHONY: build-tb build-tb_vector build-free build-free_small build-mvelim build-busy build-wake build-wake_vector build-iq build-formal_sim \
  build-sched_formal_sim
.PHONY: build-sched_tb build-sched_tb_vector build-pair_tb build-pair_tb_vector synth-run synth-sched sta sta-check sta-run

all: ci

# Run every check and count the results
# Synthesis, layout and the netlist checks are release checks outside CI (make synth, make pnr, make gls).
# Lint and elaboration run beside the test stage, while its large testbenches build, and their output
# is shown once coverage is done. The proofs and the mutants run afterwards, each on every core,
# because beside the replays they would share the cores and push checks towards their time limits.
# STAGE_START lets the count line of each stage give its wall time, and a stage whose make fails is
# counted as a failed check, so that a stage that stopped before its checks cannot pass unseen.
ci_stage = GRT_CI=1 STAGE_START=$$(date +%s) $(SUBMAKE) CONTINUE=1 $(1) \
  || { status=$$?; mkdir -p build/results/ci; echo "FAIL exit $$status" > build/results/ci/$(lastword $(1)); }

# A stage's make that is given no goal would run ci again, so a nested ci stops at once.
ci:
	@if [ -n "$$GRT_CI" ]; then echo "make ci started from within make ci"; exit 1; fi
	@rm -rf build/results
	@mkdir -p build/logs
	@{ $(call ci_stage,lint); $(call ci_stage,elab); } > build/logs/ci.beside.log 2>&1 & \
	  $(call ci_stage,test); $(call ci_stage,coverage); \
	  echo "waiting for lint and elab"; wait; cat build/logs/ci.beside.log
	@$(call ci_stage,FORMAL_JOBS=$(JOBS) formal)
	@$(call ci_stage,mutants)
	@echo
	@$(SUMMARY)

# Lint
lint:
	@rm -rf build/results/lint
	@$(SUBMAKE) -j$(JOBS) -Otarget $(LINT_BUILDS:%=lint-verilator.%) $(LINT_BUILDS:%=lint-slang.%) \
	  $(IQ_PORTS:%=lint-iq-verilator.%) $(IQ_PORTS:%=lint-iq-slang.%) \
	  $(IQ_VECTOR_PORTS:%=lint-iqv-verilator.%) $(IQ_VECTOR_PORTS:%=lint-iqv-slang.%)
	@$(SUMMARY) lint $(SUMMARY_END)

lint-verilator.%:
	@$(CHECK) lint verilator.$* -- $(VERILATOR_LINT) --top-module $(call build_top,$*) $($*_VLT) $($*_FILES)

lint-slang.%:
	@$(CHECK) lint slang.$* -- $(SLANG) --top $(call build_top,$*) $($*_SLANG_WAIVERS) $($*_FILES)

# Issue queue alone, once per port number, with the package's own warnings left to the block lint
IQ_PORTS := 0 1 2 3 4 5 6 7
IQ_FILES := rtl/sched/grt_sched_pkg.sv rtl/sched/grt_iq_age.sv rtl/sched/grt_iq.sv

lint-iq-verilator.%:
	@$(CHECK) lint verilator.iq_$* -- verilator --lint-only -Wall --top-module grt_iq -GPort=3\'d$* \
	  rtl/sched/grt_iq_lint.vlt $(IQ_FILES)

lint-iq-slang.%:
	@$(CHECK) lint slang.iq_$* -- slang --top grt_iq -Wextra -Werror --suppress-warnings rtl/sched/grt_sched_pkg.sv \
	  -G "Port=grt_sched_pkg::grt_sched_port_e'($*)" $(IQ_FILES)

# The vector queues alone, in the vector build
IQ_VECTOR_PORTS := 8 9

lint-iqv-verilator.%:
	@$(CHECK) lint verilator.iqv_$* -- verilator --lint-only -Wall --top-module grt_iq +define+GRT_VECTOR \
	  -GPort=4\'d$* rtl/sched/grt_iq_lint.vlt $(IQ_FILES)

lint-iqv-slang.%:
	@$(CHECK) lint slang.iqv_$* -- slang --top grt_iq -Wextra -Werror -DGRT_VECTOR --suppress-warnings \
	  rtl/sched/grt_sched_pkg.sv -G "Port=grt_sched_pkg::grt_sched_port_e'($*)" $(IQ_FILES)

# Testbench builds
# A failed build removes the binary, so every test of that testbench fails as not built.
# Verilator only writes the C++, and the compile runs in the job pool of the calling make, so that
# make -j JOBS bounds every compiler at once. A make without a pool compiles with JOBS jobs.
sim_compile = $(MAKE) -C build/$(1) -f V$(2).mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS))
build = mkdir -p build/$(1) build/logs; echo "BUILD  $(1)"; start=$$(date +%s); \
  { $(if $(REUSE),$(call build_reuse,$(1),$(2),$(3)),$(subst --binary,--cc --exe --main,$(VERILATOR_SIM)) $(SIM_FLAGS) \
    $(COVERAGE_FLAGS) --top-module $(2) --Mdir build/$(1) -o $(2) $(3) && $(call sim_compile,$(1),$(2))); } \
  > build/logs/build.$(1).log 2>&1 && echo "BUILT  $(1) ($$(($$(date +%s) - start)) s)" \
  || { rm -f build/$(1)/$(2); echo "FAIL   build of $(1), see build/logs/build.$(1).log"; }

# Compile the testbenches through ccache when it is installed, with its cache under build/ so that it
# needs no home folder. Verilator writes its headers just before the compile and compiles with
# precompiled headers, so the cache is told to accept fresh headers and precompiled ones.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR := $(ROOT)/build/ccache
export CCACHE_SLOPPINESS := include_file_mtime,include_file_ctime,pch_defines,time_macros
endif

# Mutant builds
# MUTANT=1 keeps every module in its own files and numbers temporaries per module, so a one-line fault changes
# only the files of its own module. REUSE names the build folder of an unmutated copy built that way: the build
# starts from its objects, verilates into a scratch folder and takes over only the files that differ, so make
# recompiles just those. A changed class header still recompiles everything, because every file includes it.
SIM_FLAGS := $(if $(MUTANT),-fno-inline -fno-dfg --output-groups 0)
build_reuse = cp -a $(REUSE)/$(1)/. build/$(1) && rm -rf build/$(1).new && \
  $(subst --binary,--cc --exe --main,$(VERILATOR_SIM)) $(SIM_FLAGS) --top-module $(2) --Mdir build/$(1).new -o $(2) $(3) && \
  (cd build/$(1).new && for file in *; do cmp -s $$file ../$(1)/$$file || cp $$file ../$(1)/; done) && \
  $(call sim_compile,$(1),$(2))

# Build and test rules of a testbench, given its check prefix, build name, folder, top module and sources
define testbench
build-$(2):
	@$$(call build,$(3),$(4),$(5))

test-$(1).%: build-$(2)
	@$$(call run_test,$(1).$$*,build/$(3)/$(4),$$*)
endef

$(eval $(call testbench,tb,tb,tb,grt_tb,-f rtl/grt_scalar.f -f rtl/grt_checkers.f -f dv/tb/tb.f))
$(eval $(call testbench,tbv,tb_vector,tb_vector,grt_tb,-f rtl/grt_vector.f -f rtl/grt_checkers.f -f dv/tb/tb.f))
$(eval $(call testbench,free,free,free_tb,grt_free_tb,-f dv/unit/free.f))
$(eval $(call testbench,free_small,free_small,free_tb_small,grt_free_tb,-GNumPhys=16 -GNumMapped=7 -f dv/unit/free.f))
$(eval $(call testbench,busy,busy,busy_tb,grt_busy_tb,-f dv/unit/busy.f))
$(eval $(call testbench,wake,wake,wake_tb,grt_sched_wake_tb,-f dv/sched_unit/wake.f))
$(eval $(call testbench,wakev,wake_vector,wake_vector_tb,grt_sched_wake_tb,+define+GRT_VECTOR -f dv/sched_unit/wake.f))

build-mvelim:
	@$(call build,mvelim_tb,grt_mvelim_tb,-f dv/unit/mvelim.f)

# One issue queue build per queue kind: ALU3, MEM0 and FP0, and V0 and VM0 of the vector build
IQ_KINDS := alu mem fp vec vmem
iq_alu_PORT := 3
iq_mem_PORT := 4
iq_fp_PORT := 6
iq_vec_PORT := 8
iq_vmem_PORT := 9
iq_vec_DEFINES := +define+GRT_VECTOR
iq_vmem_DEFINES := +define+GRT_VECTOR
# Queue kind of each test
iq_kind = $(if $(filter random_mem reset load_timing,$(1)),mem,$(if $(filter random_fp,$(1)),fp,$(if \
  $(filter random_vec,$(1)),vec,$(if $(filter random_vmem,$(1)),vmem,alu))))

build-iq: $(IQ_KINDS:%=build-iq_%)

build-iq_%:
	@$(call build,iq_$*,grt_iq_tb,$(iq_$*_DEFINES) -GQueuePort=$(iq_$*_PORT) -f dv/sched_unit/iq.f)

# The narrow configuration of the harness makes some range checks constant, so their warnings are waived.
build-formal_sim:
	@$(call build,formal_sim,grt_formal_sim,-Wno-UNSIGNED -Wno-CMPCONST -Wno-WIDTHEXPAND -f rtl/grt_scalar.f -f rtl/grt_checkers.f \
	  -f dv/formal/sim.f)

build-sched_tb:
	@$(call build,sched_tb,grt_sched_tb,$(sched_checkers_FILES) -f dv/sched/tb.f)

build-sched_tb_vector:
	@$(call build,sched_tb_vector,grt_sched_tb,$(sched_vector_checkers_FILES) -f dv/sched/tb.f)
build-pair_tb:
	@$(call build,pair_tb,grt_pair_tb,$(checkers_FILES) $(sched_checkers_FILES) -f dv/pair/pair.f)
build-pair_tb_vector:
	@$(call build,pair_tb_vector,grt_pair_tb,-f rtl/grt_vector.f -f rtl/grt_checkers.f $(sched_vector_checkers_FILES) \
	  -f dv/pair/pair.f)
# The small configuration makes some range checks of the harness constant, so their warnings are waived.
build-sched_formal_sim:
	@$(call build,sched_formal_sim,grt_sched_formal_sim,-Wno-UNSIGNED -Wno-CMPCONST -Wno-WIDTHEXPAND \
	  -Wno-WIDTHTRUNC $(sched_checkers_FILES) -f dv/sched_formal/sim.f)

# Tests
run_test = mkdir -p $(COVERAGE_DATA) && rm -f $(COVERAGE_DATA)/$(1).dat && \
  $(CHECK) test $(1) --expect '^PASS $(3) seed $(or $(SEED),[0-9]+)( |$$)' --timeout $(TEST_TIMEOUT) -- \
  $(2) +test=$(3) $(if $(SEED),+seed=$(SEED)) +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),1) \
  +verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat

# Start the large testbench builds ahead of every other check, that of the vector build first because
# its replays are the longest checks, and then those replays, the pairings and the scalar replays
TEST_FIRST = build-pair_tb_vector build-tb_vector build-pair_tb build-tb build-sched_tb build-sched_tb_vector \
  $(REPLAYV_CHECKS:%=test-%) $(PAIRV_CHECKS:%=test-%) $(PAIR_CHECKS:%=test-%) $(REPLAY_CHECKS:%=test-%)
test: SUBMAKE += $(TEST_FIRST)

test:
	@rm -rf build/results/test
	@$(SUBMAKE) -j$(JOBS) -Otarget $(TEST_CHECKS:%=test-%) $(REPLAY_CHECKS:%=test-%) $(REPLAYV_CHECKS:%=test-%) \
	  $(SCHED_REPLAY_CHECKS:%=test-%) $(SCHEDV_REPLAY_CHECKS:%=test-%) $(PAIR_CHECKS:%=test-%) $(PAIRV_CHECKS:%=test-%)
	@$(SUMMARY) test $(SUMMARY_END)

test-mvelim.%: build-mvelim
	@$(call run_test,mvelim.$*,build/mvelim_tb/grt_mvelim_tb,$*)

# Spike replay
# A failed or missing trace rule removes the trace, so both replays of that program fail on the missing file.
case-trace.%:
	@mkdir -p build/logs
	@$(SUBMAKE) build/cases/$*.trace > build/logs/trace.$*.log 2>&1 \
	  || { rm -f build/cases/$*.trace; echo "FAIL   trace of $*, see build/logs/trace.$*.log"; }

test-replay.%: build-tb case-trace.%
	@$(call run_test,replay.$*,build/tb/grt_tb,replay) +trace_file=build/cases/$*.trace

test-replay_perf.%: build-tb case-trace.%
	@$(call run_test,replay_perf.$*,build/tb/grt_tb,replay_perf) +trace_file=build/cases/$*.trace

test-replayv.none:
	@$(CHECK) test replayv.none -- sh -c 'echo "CASES_VEC lists no vector program to replay"; exit 1'

test-replayv.%: build-tb_vector case-trace.%
	@$(call run_test,replayv.$*,build/tb_vector/grt_tb,replay) +trace_file=build/cases/$*.trace

# Sum the integer programs' replay_perf runs, each of which must have passed with one throughput line
# Without a log, awk reads the empty standard input and the sum fails.
REPLAY_SUM := /^PASS replay_perf / { passed[FILENAME] = 1 } \
  /^throughput [0-9.]+ uops\/cycle [0-9]+ uops [0-9]+ cycles$$/ { uops += $$4; cycles += $$6; lines[FILENAME]++ } \
  END { if (ARGC < 2) print "no integer program in CASES_INT"; \
    for (i = 1; i < ARGC; i++) if (!passed[ARGV[i]] || lines[ARGV[i]] != 1) { \
      print ARGV[i] ": no passing run with one throughput line"; failed = 1 } \
    if (failed || cycles == 0) exit 1; \
    printf "throughput %.2f uops/cycle %d uops %d cycles over %d programs (minimum %s)\n", \
      uops / cycles, uops, cycles, ARGC - 1, min; \
    exit (uops / cycles < min) }

REPLAY_INT_RUNS = $(CASES_INT:%=test-replay_perf.%)

.SECONDEXPANSION:

# Each queue test builds only the queue kind it runs on
test-iq.%: build-iq_$$(call iq_kind,$$*)
	@$(call run_test,iq.$*,build/iq_$(call iq_kind,$*)/grt_iq_tb,$*)

test-replay_perf.int: $$(REPLAY_INT_RUNS)
	@$(CHECK) test replay_perf.int -- awk -v min=$(REPLAY_MIN) '$(REPLAY_SUM)' $(CASES_INT:%=build/logs/replay_perf.%.log) < /dev/null
	@sed 's/^/       /' build/logs/replay_perf.int.log

test-sched.%: build-sched_tb
	@$(call run_test,sched.$*,build/sched_tb/grt_sched_tb,$*)

test-sched_replay.%: build-sched_tb case-trace.%
	@$(call run_test,sched_replay.$*,build/sched_tb/grt_sched_tb,replay) +trace_file=build/cases/$*.trace

test-sched_replay_perf.%: build-sched_tb case-trace.%
	@$(call run_test,sched_replay_perf.$*,build/sched_tb/grt_sched_tb,replay_perf) +trace_file=build/cases/$*.trace
	@grep -h '^\[[0-9]*\] throughput' build/logs/sched_replay_perf.$*.log | sed 's/^/       /' || true

test-schedv.%: build-sched_tb_vector
	@$(call run_test,schedv.$*,build/sched_tb_vector/grt_sched_tb,$*)

test-schedv_replay.%: build-sched_tb_vector case-trace.%
	@$(call run_test,schedv_replay.$*,build/sched_tb_vector/grt_sched_tb,replay) +trace_file=build/cases/$*.trace
$(PAIR_TESTS:%=test-pair.%): test-pair.%: build-pair_tb
	@$(call run_test,pair.$*,build/pair_tb/grt_pair_tb,$*)

test-pair.%: build-pair_tb case-trace.%
	@$(call run_test,pair.$*,build/pair_tb/grt_pair_tb,replay) +trace_file=build/cases/$*.trace

# The longest vector-build replays take up to 150 s of processor time, which exceeds the default limit on a
# heavily loaded machine, so these checks get a longer wall-clock limit.
test-pairv.%: TEST_TIMEOUT = $(PAIRV_TIMEOUT)
PAIRV_TIMEOUT ?= 1200

$(PAIR_TESTS:%=test-pairv.%): test-pairv.%: build-pair_tb_vector
	@$(call run_test,pairv.$*,build/pair_tb_vector/grt_pair_tb,$*)

test-pairv.%: build-pair_tb_vector case-trace.%
	@$(call run_test,pairv.$*,build/pair_tb_vector/grt_pair_tb,replay) +trace_file=build/cases/$*.trace

test-formal_sim.%: build-formal_sim
	@$(call run_test,formal_sim.$*,build/formal_sim/grt_formal_sim,$*)

test-sched_formal_sim.%: build-sched_formal_sim
	@$(call run_test,sched_formal_sim.$*,build/sched_formal_sim/grt_sched_formal_sim,$*)

# Elaboration
elab:
	@rm -rf build/results/elab
	@$(SUBMAKE) -j2 -Otarget elab-scalar elab-small elab-vector elab-sched elab-sched_vector
	@$(SUMMARY) elab $(SUMMARY_END)

elab-%:
	@mkdir -p build/elab
	@$(CHECK) elab elab.$* -- $(YOSYS) -q -l build/elab/$*.log \
	  -p 'read_slang $($*_FILES) $($*_ELAB_FLAGS) --top $(call build_top,$*); script $(or $($*_ELAB),syn/grt_elab.ys)'
	@grep -q '^PASS' build/results/elab/elab.$* || { \
	  sed -n '/^== loops/,/^== end/p' build/elab/$*.log | grep -E '^(== |$(call build_top,$*)/|Warning: |    wire )' | grep -v '^== end'; \
	  grep -E '^ERROR|error:' build/elab/$*.log; } | head -n 60 | sed 's/^/       /'

# Synthesis through the OpenROAD flow scripts
# The scalar build is the flow's base variant and the vector build its vector variant, each with
# its own flip-flop limit and timing report. The builds synthesize one after the other, because
# each can take several GB.
# Every module is kept (SYNTH_HIERARCHICAL=1, SYNTH_MINIMUM_KEEP_SIZE=0), so that ABC maps each
# module on its own. A flat netlist of the scalar build is about 170,000 cells in one ABC run,
# which did not finish within the 3,600 s limit. The kept modules cost area at their boundaries,
# so the area of make synth is that of the hierarchical netlist, and make area reads the same one.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_BUILDS ?= scalar vector
SYNTH_BUILD ?= scalar
scalar_VARIANT := base
vector_VARIANT := vector
scalar_FF_LIMIT := 14000
vector_FF_LIMIT := 18000
scalar_STA_REPORT := build/sta/grt_rename_sta.rpt
vector_STA_REPORT := build/sta/grt_rename_vector_sta.rpt
# The issue scheduler is a design of its own, with its own constraints, timing script and stages.
# It synthesizes through make synth-sched, outside make synth.
sched_VARIANT := sched
sched_DESIGN := grt_sched
sched_FF_LIMIT := 14400
sched_STA_REPORT := build/sta/grt_sched_sta.rpt
sched_STA_SCRIPT := syn/grt_sched_sta.tcl
sched_STA_STAGES := select_loop queue_write arrival delay_line broadcast ports
# The vector build has no flip-flop budget of its own, so its count is reported without a limit.
sched_vector_VARIANT := sched_vector
sched_vector_DESIGN := grt_sched
sched_vector_FF_LIMIT :=
sched_vector_STA_REPORT := build/sta/grt_sched_vector_sta.rpt
sched_vector_STA_SCRIPT := $(sched_STA_SCRIPT)
sched_vector_STA_STAGES := $(sched_STA_STAGES)
SYNTH_DESIGN = $(or $($(SYNTH_BUILD)_DESIGN),grt_rename)
STA_SCRIPT = $(or $($(SYNTH_BUILD)_STA_SCRIPT),syn/grt_sta.tcl)
STA_STAGES = $(or $($(SYNTH_BUILD)_STA_STAGES),S1 S2 retirement recovery handshake)
# Call the flow and name its folders, given the kind of folder and the variant
FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk
flow_dir = build/orfs/$(1)/asap7/$(or $(3),grt_rename)/$(2)
SCALAR_NETLIST := $(call flow_dir,results,base)/1_2_yosys.v
SYNTH_KEEP := SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0
ORFS = $(FLOW_MAKE) FLOW_VARIANT=$($(SYNTH_BUILD)_VARIANT) $(SYNTH_KEEP)
ORFS_REPORTS = $(call flow_dir,reports,$($(SYNTH_BUILD)_VARIANT),$(SYNTH_DESIGN))
ORFS_RESULTS = $(call flow_dir,results,$($(SYNTH_BUILD)_VARIANT),$(SYNTH_DESIGN))
SYNTH_STAT = $(ORFS_REPORTS)/synth_stat.txt
FF_LIMIT = $($(SYNTH_BUILD)_FF_LIMIT)

synth:
	@rm -rf build/results/synth
	@$(SUBMAKE) -j1 $(SYNTH_BUILDS:%=synth-check.%)
	@$(SUMMARY) synth $(SUMMARY_END)

SCHED_SYNTH_BUILDS ?= sched sched_vector

synth-sched:
	@$(SUBMAKE) SYNTH_BUILDS="$(SCHED_SYNTH_BUILDS)" synth

synth-check.%:
	@$(CHECK) synth synth.$* --timeout 3600 -- $(SUBMAKE) SYNTH_BUILD=$* synth-run
	@grep -h '^flip-flop bits' build/logs/synth.$*.log || echo "flip-flop bits: not found"
	@$(SUBMAKE) SYNTH_BUILD=$* STA_GROUP=synth sta-check

# Synthesize from scratch, so that a changed config.mk takes effect
# Sum every flip-flop cell of the stat report, a multi-bit cell (H2V2, V2) by its bits, and fail
# past the limit or on a cell left unmapped. The design hierarchy section of the report counts
# the cells of every module with its instances, and a flat netlist has only the top module's section.
# Run the flow's synthesis with one job, because its rule for the netlist and the SDC names both
# files, so parallel jobs start two syntheses that overwrite each other's files.
FF_COUNT := /^=== / { section = ($$2 == "design" ? "hier" : ($$2 == top ? "top" : "")); cells = 0 } \
  section && $$1 ~ /^[0-9]+$$/ { type = $$NF; \
    if (type == "cells") { cells = 1; seen[section] = 1; next } \
    if (type == "submodules") { cells = 0; next } \
    if (!cells) next; \
    generic[section] += type ~ /^\$$/; n = 1; \
    if (match(type, /V[0-9]+X/)) n = substr(type, RSTART + 1, RLENGTH - 2); \
    if (match(type, /H[0-9]+V/)) n *= substr(type, RSTART + 1, RLENGTH - 2); \
    if (type ~ /^(DFF|SDF)/) bits[section] += $$1 * n } \
  END { section = seen["hier"] ? "hier" : "top"; \
    if (seen[section] && !generic[section]) print bits[section] + 0 }

synth-run:
	$(ORFS) clean_synth
	$(ORFS) -j1 synth
	@bits=$$(awk -v top=$(SYNTH_DESIGN) '$(FF_COUNT)' $(SYNTH_STAT)); \
	if [ -z "$$bits" ]; then echo "flip-flop bits: not parsed from $(SYNTH_STAT)"; exit 1; fi; \
	if [ -z "$(FF_LIMIT)" ]; then echo "flip-flop bits: $$bits (no limit)"; exit 0; fi; \
	echo "flip-flop bits: $$bits (limit $(FF_LIMIT))"; \
	[ "$$bits" -le $(FF_LIMIT) ]

# Layout through the OpenROAD flow scripts, outside CI
# The whole block is past the flow's reach on this machine, so the layout runs the small sizes
# (FLOW_VARIANT=small, GRT_SMALL) from the same config and SDC. Every group, retirement and
# walk width is kept, so the S2 path and the retirement path are each inside the one run.
# The scheduler's layout (make pnr-sched) runs its small sizes the same way (FLOW_VARIANT=sched_small,
# GRT_SCHED_SMALL) and keeps every module in synthesis as make synth does. The flow runs on 4
# threads to bound the memory of detailed routing, which grows with the thread count.
# The scheduler is past the cell limit even at its small sizes, so make pnr-sched-units lays out
# its units one after another from the same config (FLOW_VARIANT=sched_unit_<unit>) with the
# budgets of grt_sched_unit.sdc on every port. make pnr-sched PNR_UNIT=<unit> runs one of them.
# A unit runs at full size when its synthesized count is under the limit, else at its small
# sizes (<unit>_PNR_SIZE=small). grt_sched_dispatch is left out, being past the limit alone.
PNR_BUILD ?= rename
rename_PNR_VARIANT := small
rename_PNR_DESIGN := grt_rename
rename_PNR_GROUP := pnr
sched_PNR_VARIANT := sched_small
sched_PNR_DESIGN := grt_sched
sched_PNR_GROUP := pnr_sched
sched_PNR_FLAGS := $(SYNTH_KEEP) NUM_CORES=4
sched_PNR_CELL_LIMIT := 40000
PNR_UNITS := load wake iq_alu iq_mem
iq_alu_PNR_DESIGN := grt_iq
iq_mem_PNR_DESIGN := grt_iq
wake_PNR_DESIGN := grt_sched_wake
load_PNR_DESIGN := grt_sched_load
sched_unit_PNR_VARIANT = sched_unit_$(PNR_UNIT)$(if $(filter small,$($(PNR_UNIT)_PNR_SIZE)),_small)
sched_unit_PNR_DESIGN = $($(PNR_UNIT)_PNR_DESIGN)
sched_unit_PNR_GROUP = pnr_sched_$(PNR_UNIT)
sched_unit_PNR_FLAGS := $(SYNTH_KEEP) NUM_CORES=2
sched_unit_PNR_CELL_LIMIT := 40000
PNR_VARIANT = $($(PNR_BUILD)_PNR_VARIANT)
PNR_GROUP = $($(PNR_BUILD)_PNR_GROUP)
PNR_ORFS = $(FLOW_MAKE) FLOW_VARIANT=$(PNR_VARIANT) $($(PNR_BUILD)_PNR_FLAGS)
PNR_RESULTS = $(call flow_dir,results,$(PNR_VARIANT),$($(PNR_BUILD)_PNR_DESIGN))
PNR_LOGS = $(call flow_dir,logs,$(PNR_VARIANT),$($(PNR_BUILD)_PNR_DESIGN))
PNR_REPORTS = $(call flow_dir,reports,$(PNR_VARIANT),$($(PNR_BUILD)_PNR_DESIGN))
PNR_PERIOD := 3125

# Peak memory of the flow, the largest of its steps, each of which is a process of its own
PNR_PEAK := /Peak memory: [0-9]+KB/ { kb = $$NF; sub(/KB\.$$/, "", kb); \
    if (kb + 0 > peak) { peak = kb + 0; step = FILENAME; sub(/.*\//, "", step) } } \
  END { if (peak) printf "flow peak memory: %.2f GB in %s\n", peak / 1048576, step; \
    else print "flow peak memory: not found" }

# Check the final layout even after a failed flow, so that every missing report is listed.
# The check times WC and BC again on 6_final.odb with the flow's SPEF, because the flow's
# own timing report gives only the worst over both corners.
pnr:
	@$(SUBMAKE) PNR_BUILD=rename pnr-build

pnr-sched:
ifeq ($(PNR_UNIT),)
	@$(SUBMAKE) PNR_BUILD=sched pnr-build
else ifeq ($($(PNR_UNIT)_PNR_DESIGN),)
	@echo "unknown scheduler unit $(PNR_UNIT), expected one of $(PNR_UNITS)"; exit 1
else
	@$(SUBMAKE) PNR_BUILD=sched_unit pnr-build
endif

# Lay out every unit, one at a time to bound the memory, and count them all at the end
pnr-sched-units:
	@for unit in $(PNR_UNITS); do $(SUBMAKE) PNR_UNIT=$$unit pnr-sched || true; done
	@status=0; for unit in $(PNR_UNITS); do \
	  for check in flow report; do \
	    test -f build/results/pnr_sched_$$unit/pnr_sched_$$unit.$$check || { echo "failed: no result for pnr_sched_$$unit.$$check"; status=1; }; \
	  done; \
	  $(SUMMARY) pnr_sched_$$unit || status=1; \
	done; exit $$status

pnr-build:
	@rm -rf build/results/$(PNR_GROUP)
	@start=$$(date +%s); \
	$(CHECK) $(PNR_GROUP) $(PNR_GROUP).flow --timeout 14400 -- $(SUBMAKE) PNR_BUILD=$(PNR_BUILD) pnr-run; \
	echo "flow wall time: $$(($$(date +%s) - start)) s"
	@awk '$(PNR_PEAK)' $(PNR_LOGS)/*.log 2>/dev/null || echo "flow peak memory: no step log in $(PNR_LOGS)"
	@$(CHECK) $(PNR_GROUP) $(PNR_GROUP).report --timeout 3600 -- $(SUBMAKE) PNR_BUILD=$(PNR_BUILD) pnr-check
	@grep -h '^synthesized cells\|^layout stopped' build/logs/$(PNR_GROUP).flow.log || true
	@sed -n '/^  miss:/p; /^standard cells/,$$p' build/logs/$(PNR_GROUP).report.log
	@$(SUMMARY) $(PNR_GROUP)

pnr-check:
	@wc=$$($(PNR_ORFS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	bc=$$($(PNR_ORFS) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	if [ -z "$$wc" ] || [ -z "$$bc" ]; then echo "no Liberty files from the flow"; exit 1; fi; \
	env WC_LIB_FILES="$$wc" BC_LIB_FILES="$$bc" PNR_RESULTS=$(PNR_RESULTS) PNR_PERIOD=$(PNR_PERIOD) \
	  PNR_LOGS=$(PNR_LOGS) PNR_REPORTS=$(PNR_REPORTS) \
	  openroad -no_init -no_splash -exit syn/grt_pnr_check.tcl

pnr-run:
	$(PNR_ORFS) clean_all
	$(PNR_ORFS) -j1 synth
	@$(SUBMAKE) PNR_BUILD=$(PNR_BUILD) pnr-cells
	$(PNR_ORFS) -j1 finish

# Stop after synthesis past the build's cell limit, before a placement and routing that would run
# out of memory on this machine. The count is that of every module with its instances, or of the
# top module in a flat netlist.
PNR_CELL_LIMIT = $($(PNR_BUILD)_PNR_CELL_LIMIT)
PNR_CELLS := /^=== / { section = ($$2 == "design" ? "hier" : ($$2 == top ? "top" : "")) } \
  section && $$NF == "cells" && $$1 ~ /^[0-9]+$$/ { count[section] = $$1 } \
  /Chip area for top module/ { top_area = $$NF } \
  /Chip area for module/ { name = $$(NF - 1); gsub(/[\\:\047]/, "", name); if (name == top) area = $$NF } \
  END { if (top_area != "") area = top_area; \
    if ("hier" in count) print count["hier"], area; else if ("top" in count) print count["top"], area }

pnr-cells:
ifneq ($(PNR_CELL_LIMIT),)
	@set -- $$(awk -v top=$($(PNR_BUILD)_PNR_DESIGN) '$(PNR_CELLS)' $(PNR_REPORTS)/synth_stat.txt); \
	cells=$${1:-}; \
	if [ -z "$$cells" ]; then echo "synthesized cells: not parsed from $(PNR_REPORTS)/synth_stat.txt"; exit 1; fi; \
	echo "synthesized cells: $$cells, $${2:-unknown} um^2 (limit $(PNR_CELL_LIMIT) cells)"; \
	[ "$$cells" -le $(PNR_CELL_LIMIT) ] || { echo "layout stopped after synthesis, past the cell limit"; exit 1; }
else
	@echo "synthesized cells: no limit"
endif

# Area by unit and structure, outside CI
# grt_area.py reads the netlist of make synth, in which every module is kept, sums each instance
# and shares its cells out to the registers and output ports they feed. A netlist older than the
# RTL fails the check, so you must run make synth SYNTH_BUILDS=scalar again after every RTL change.
area:
	@rm -rf build/results/area
	@$(CHECK) area area.hier -- $(SUBMAKE) AREA_NETLIST=$(SCALAR_NETLIST) AREA_REPORT=build/area/hier.txt area-report
	@sed -n '/^total area/p; /^== units/,/^$$/p' build/area/hier.txt 2>/dev/null || echo "unit table: not found"
	@$(SUMMARY) area

# The scheduler's area reads the netlist of make synth-sched, which you can name with
# SCHED_AREA_NETLIST, and groups its registers into the structures of the scheduler.
SCHED_AREA_NETLIST ?= $(call flow_dir,results,sched,grt_sched)/1_2_yosys.v

area-sched:
	@rm -rf build/results/area_sched
	@$(CHECK) area_sched area.sched -- $(SUBMAKE) SYNTH_BUILD=sched AREA_NETLIST=$(SCHED_AREA_NETLIST) \
	  AREA_REPORT=build/area/sched.txt AREA_FLAGS="--top grt_sched --structures sched" AREA_SYNTH=synth-sched area-report
	@sed -n '/^total area/p; /^== units/,/^$$/p; /^== scheduler structures/,/^$$/p' build/area/sched.txt 2>/dev/null \
	  || echo "unit table: not found"
	@$(SUMMARY) area_sched

AREA_SYNTH ?= synth SYNTH_BUILDS=scalar

area-report:
	@test -s $(AREA_NETLIST) || { echo "no netlist $(AREA_NETLIST), run make $(AREA_SYNTH) first"; exit 1; }
	@newer=$$(find rtl -newer $(AREA_NETLIST) -type f | head -n 5); \
	if [ -n "$$newer" ]; then echo "RTL newer than $(AREA_NETLIST):" $$newer; exit 1; fi
	@libs=$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	if [ -z "$$libs" ]; then echo "no Liberty files from the flow"; exit 1; fi; \
	$(PYTHON) scripts/grt_area.py $(AREA_NETLIST) $(AREA_REPORT) --libs "$$libs" $(AREA_FLAGS)

# Area of one module synthesized alone, to compare a change before and after
# The run repeats the flow's synthesis steps on UNIT with the flow's Liberty files, don't-use
# cells and ABC area script. UNIT_ROOT can name a copy of the repository that holds the change,
# and UNIT_DONT_USE adds cells to the don't-use list.
UNIT ?= grt_sched_dispatch
UNIT_PARAMS ?=
UNIT_NAME ?= $(UNIT)
UNIT_ROOT ?= $(ROOT)
UNIT_LIST ?= rtl/sched/grt_sched.f
UNIT_DONT_USE ?=
UNIT_TIMEOUT ?= 3600
UNIT_WORK = build/area/unit/$(UNIT_NAME)

area-unit:
	@rm -f build/results/area_unit/area_unit.$(UNIT_NAME)
	@$(CHECK) area_unit area_unit.$(UNIT_NAME) --timeout $(UNIT_TIMEOUT) -- $(SUBMAKE) SYNTH_BUILD=sched area-unit-run
	@grep -E '^ +Chip area|cells$$' $(UNIT_WORK)/stat.txt 2>/dev/null | tail -n 2 || echo "stat report: not found"

area-unit-run:
	@mkdir -p $(UNIT_WORK)
	@files=$$(grep -v '^[[:space:]]*\(//\|$$\)' $(UNIT_ROOT)/$(UNIT_LIST) | grep -v '^+' | sed 's|^|$(UNIT_ROOT)/|'); \
	defines=$$(grep '^+define+' $(UNIT_ROOT)/$(UNIT_LIST) | sed 's/^+define+//'); \
	eval "$$($(ORFS) print-LIB_FILES print-DONT_USE_CELLS print-ABC_DRIVER_CELL print-ABC_LOAD_IN_FF \
	  print-TIEHI_CELL_AND_PORT print-TIELO_CELL_AND_PORT print-MIN_BUF_CELL_AND_PORTS print-ABC_CLOCK_PERIOD_IN_PS \
	  | sed -n 's/^\([A-Z_]*\): *\(.*\)/export \1="\2"/p')"; \
	test -n "$$LIB_FILES" || { echo "no Liberty files from the flow"; exit 1; }; \
	echo "synthesizing $(UNIT) $(UNIT_PARAMS) from $(UNIT_ROOT)"; \
	env FLOW_HOME=$(FLOW_HOME) UNIT_TOP=$(UNIT) UNIT_PARAMS="$(UNIT_PARAMS)" UNIT_DEFINES="$$defines" \
	  UNIT_FILES="$$files" UNIT_WORK=$(UNIT_WORK) UNIT_PERIOD=$$ABC_CLOCK_PERIOD_IN_PS \
	  DONT_USE_CELLS="$$DONT_USE_CELLS $(UNIT_DONT_USE)" \
	  $(YOSYS) -q -l $(UNIT_WORK)/yosys.log -c syn/grt_unit_synth.tcl

# Static timing of the synthesized netlist at the slow corner, failing on negative setup slack
# or on a stage missing from the summary
STA_REPORT = $($(SYNTH_BUILD)_STA_REPORT)
STA_GROUP ?= sta

sta:
	@rm -rf build/results/sta
	@$(SUBMAKE) $(SYNTH_BUILDS:%=sta-check.%)
	@$(SUMMARY) sta $(SUMMARY_END)

sta-check.%:
	@$(SUBMAKE) SYNTH_BUILD=$* sta-check

sta-check:
	@$(CHECK) $(STA_GROUP) sta.$(SYNTH_BUILD) --timeout 1800 -- $(SUBMAKE) SYNTH_BUILD=$(SYNTH_BUILD) sta-run
	@sed -n '/^== summary/,/^== end/p' $(STA_REPORT) 2>/dev/null | grep -E '^(stage|link|overall)' \
	  || echo "timing summary: not found"

sta-run:
	@mkdir -p build/sta
	@rm -f $(STA_REPORT)
	@test -s $(ORFS_RESULTS)/1_2_yosys.v || { echo "no netlist, run make synth first"; exit 1; }
	@wc=$$($(ORFS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	bc=$$($(ORFS) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	if [ -z "$$wc" ] || [ -z "$$bc" ]; then echo "no Liberty files from the flow"; exit 1; fi; \
	echo "sta on $(ORFS_RESULTS)/1_2_yosys.v, report in $(STA_REPORT)"; \
	env STA_NETLIST=$(ORFS_RESULTS)/1_2_yosys.v STA_SDC=$(ROOT)/syn/$(SYNTH_DESIGN).sdc \
	  WC_LIB_FILES="$$wc" BC_LIB_FILES="$$bc" \
	  sta -no_init -no_splash -exit $(STA_SCRIPT) > $(STA_REPORT) 2>&1
	@awk '/^== summary/ { on = 1 } \
	  on && /^stage ($(subst $(space),|,$(STA_STAGES))): worst setup slack -?[0-9.]+ ps/ { stage[$$2] = 1; if ($$6 < 0) bad = 1 } \
	  on && /^overall: worst setup slack -?[0-9.]+ ps/ { overall = 1; if ($$5 < 0) bad = 1 } \
	  /^== end/ { done = 1 } \
	  END { n = 0; for (s in stage) n++; \
	    if (!done || n != $(words $(STA_STAGES)) || !overall) { print "timing summary incomplete in $(STA_REPORT)"; exit 1 } \
	    if (bad) { print "negative setup slack at WC, see $(STA_REPORT)"; exit 1 } }' $(STA_REPORT)

# Gate-level checks of the synthesized netlists, outside CI
# The reset check runs a netlist in Icarus on the cell models of the flow, with every flop at X.
# The top-level test runs it in Verilator behind the typed wrapper of dv/gls, without the bound
# checkers, which read RTL internals. Verilator cannot build the netlist on the cell models within
# the memory and time of this machine (see dv/README.rst), so Yosys first flattens it onto the
# Liberty functions of its cells.
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_LIBERTY = $(foreach group,AO INVBUF OA SEQ SIMPLE, \
  $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)_RVT_TT_nldm_*.lib*))
GLS_TEST_TIMEOUT ?= 1800
GLS_VERILATOR := verilator --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
  -j $(JOBS) rtl/grt_lint.vlt

# Netlist, tops, files, test and test bug of each block
# The rename block's test bug ties to 0 the D pin of the flop rename_dispatch_uop_s3[44], which
# holds bit 0 of slot 0's destination tag in the S3 output register.
GLS_TEST := random_mix
GLS_rename_NETLIST = $(SCALAR_NETLIST)
GLS_rename_DIR := build/gls
GLS_rename_GROUP := gls
GLS_rename_CHECK := gls.
GLS_rename_TOP := grt_rename
GLS_rename_TB := grt_tb
GLS_rename_WRAPPER := -f dv/gls/tb.f
GLS_rename_TB_FILES := -f dv/tb/tb.f
GLS_rename_SYNTH := make synth
GLS_rename_RESET := grt_gls_reset_tb dv/gls/reset.f
GLS_rename_DEFINES :=
GLS_rename_TEST = $(GLS_TEST)
GLS_rename_PASS = ^PASS $(GLS_TEST) seed [0-9]+( |$$)
GLS_rename_ERROR = ^ERROR $(GLS_TEST) seed [0-9]+ cycle [0-9]+:
GLS_rename_BUG := --module grt_rename --instance '^rename_dispatch_uop_s3\[44\]\$$' --pin D --value "1'b0"

# The scheduler's netlist is the hierarchical one of make synth-sched, and its test is
# random_load, the mix with the most loads, misses and retries. Its test bug ties to 0 the
# D pin of the flop iq_exec_issue_is[45] of queue ALU0, which holds bit 0 of the destination tag
# on the issue output of port 0. A netlist of the small sizes needs GLS_SCHED_DEFINES=+define+GRT_SCHED_SMALL.
SCHED_NETLIST ?= $(call flow_dir,results,sched,grt_sched)/1_2_yosys.v
GLS_SCHED_TEST ?= random_load
GLS_SCHED_DEFINES ?=
GLS_sched_NETLIST = $(SCHED_NETLIST)
GLS_sched_DIR := build/gls_sched
GLS_sched_GROUP := gls_sched
GLS_sched_CHECK := gls_sched.
GLS_sched_TOP := grt_sched
GLS_sched_TB := grt_sched_tb
GLS_sched_WRAPPER := -f dv/gls/sched_tb.f
GLS_sched_TB_FILES := -f dv/sched/tb.f
GLS_sched_SYNTH := make synth-sched
GLS_sched_RESET := grt_gls_sched_reset_tb dv/gls/sched_reset.f
GLS_sched_DEFINES = $(GLS_SCHED_DEFINES)
GLS_sched_TEST = $(GLS_SCHED_TEST)
GLS_sched_PASS = ^PASS $(GLS_SCHED_TEST) seed [0-9]+( |$$)
GLS_sched_ERROR := ^ERROR \[[0-9]+\]
GLS_sched_BUG := --module 'grt_iq$$grt_sched.g_queue[0].u_grt_iq' --instance '^iq_exec_issue_is\[45\]\$$' \
  --pin D --value "1'b0"

# Flatten, verilate and compile in turn, so that Verilator has freed its memory before the compiler
# starts, and report the wall time and peak memory of the whole build, given the build name, the
# netlist, the build folder and the block
gls_build = rm -rf $(3)/tb $(3)/$(GLS_$(4)_TOP)_flat.v; mkdir -p $(3)/tb build/logs; echo "BUILD  $(1)"; \
  ( test -s $(2) || { echo "no netlist at $(2), run $(GLS_$(4)_SYNTH) first"; exit 1; }; \
    test -n "$(strip $(GLS_LIBERTY))" || { echo "no Liberty files under $(FLOW_HOME)"; exit 1; }; \
    /usr/bin/time -v sh -c '$(YOSYS) -q -l $(3)/flatten.log \
      -p "$(foreach lib,$(GLS_LIBERTY),read_liberty -ignore_miss_func $(lib);) read_verilog $(2); \
        hierarchy -check -top $(GLS_$(4)_TOP); script dv/gls/grt_gls_flatten.ys; \
        write_verilog -noattr $(3)/$(GLS_$(4)_TOP)_flat.v" && \
      $(GLS_VERILATOR) +define+GRT_GLS $(GLS_$(4)_DEFINES) --top-module $(GLS_$(4)_TB) --Mdir $(3)/tb -o $(GLS_$(4)_TB) \
        $(GLS_$(4)_WRAPPER) $(3)/$(GLS_$(4)_TOP)_flat.v $(GLS_$(4)_TB_FILES) && \
      $(MAKE) --no-print-directory -C $(3)/tb -f V$(GLS_$(4)_TB).mk -j $(JOBS)' ) \
  > build/logs/build.$(1).log 2>&1 || { rm -f $(3)/tb/$(GLS_$(4)_TB); echo "FAIL   build of $(1), see build/logs/build.$(1).log"; }; \
  grep -E 'Elapsed \(wall|Maximum resident' build/logs/build.$(1).log | sed 's/^[[:space:]]*/       /'

# Reset check, top-level test and test bug of a block, given the target suffix and the block
# The test bug passes only when the test fails by a check of the testbench or its watchdog, and a
# build error or a time-out fails it.
define gls_rules
gls$(1):
	@rm -rf build/results/$$(GLS_$(2)_GROUP)
	@test -s $$(GLS_$(2)_NETLIST) || echo "no netlist at $$(GLS_$(2)_NETLIST), run $$(GLS_$(2)_SYNTH) first"
	@$$(SUBMAKE) gls$(1)-reset gls$(1)-test
	@$$(SUMMARY) $$(GLS_$(2)_GROUP)

gls$(1)-reset:
	@$$(CHECK) $$(GLS_$(2)_GROUP) $$(GLS_$(2)_CHECK)reset --expect '^PASS gls reset idle 0$$$$' --timeout 1800 -- \
	  env GLS_DEFINES='$$(GLS_$(2)_DEFINES)' dv/gls/grt_gls_reset.sh $$(GLS_$(2)_DIR)/reset $$(GLS_$(2)_RESET) $$(GLS_$(2)_NETLIST) $$(GLS_CELLS)

gls$(1)-test: build-gls$(1)
	@$$(CHECK) $$(GLS_$(2)_GROUP) $$(GLS_$(2)_CHECK)$$(GLS_$(2)_TEST) --expect '$$(GLS_$(2)_PASS)' \
	  --timeout $$(GLS_TEST_TIMEOUT) -- \
	  $$(GLS_$(2)_DIR)/tb/$$(GLS_$(2)_TB) +test=$$(GLS_$(2)_TEST) +verilator+rand+reset+2 +verilator+seed+1

build-gls$(1):
	@$$(call gls_build,$$(GLS_$(2)_GROUP),$$(GLS_$(2)_NETLIST),$$(GLS_$(2)_DIR),$(2))

gls$(1)-bug: build-gls$(1)-bug
	@rm -rf build/results/$$(GLS_$(2)_GROUP)_bug
	@$$(CHECK) $$(GLS_$(2)_GROUP)_bug $$(GLS_$(2)_CHECK)$$(GLS_$(2)_TEST).test_bug --expect '$$(GLS_$(2)_ERROR)' \
	  --timeout $$(GLS_TEST_TIMEOUT) -- \
	  sh -c 'test -x "$$$$1" && ! "$$$$@"' sh $$(GLS_$(2)_DIR)/bug/tb/$$(GLS_$(2)_TB) +test=$$(GLS_$(2)_TEST) \
	  +verilator+rand+reset+2 +verilator+seed+1
	@$$(SUMMARY) $$(GLS_$(2)_GROUP)_bug

build-gls$(1)-bug:
	@mkdir -p $$(GLS_$(2)_DIR)/bug build/logs
	@rm -f $$(GLS_$(2)_DIR)/bug/$$(GLS_$(2)_TOP)_bug.v
	@$$(PYTHON) dv/gls/grt_gls_bug.py $$(GLS_$(2)_NETLIST) $$(GLS_$(2)_DIR)/bug/$$(GLS_$(2)_TOP)_bug.v $$(GLS_$(2)_BUG) \
	  | tee build/logs/$$(GLS_$(2)_CHECK)bug.log
	@$$(call gls_build,$$(GLS_$(2)_GROUP)_bug,$$(GLS_$(2)_DIR)/bug/$$(GLS_$(2)_TOP)_bug.v,$$(GLS_$(2)_DIR)/bug,$(2))
endef

$(eval $(call gls_rules,,rename))
$(eval $(call gls_rules,-sched,sched))

# Deliberate test bugs, one table for each block
MUTANT_TABLES := dv/mutants/mutants.tsv dv/mutants/sched_mutants.tsv

mutants:
	@rm -rf build/results/mutants
	@MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) REF_JOBS=$(JOBS) \
	  $(ROOT)/scripts/grt_mutant_run.sh $(MUTANT_TABLES)
	@$(SUMMARY) mutants $(SUMMARY_END)

# Spike cases
CASES_INT := sort search crc string list matmul calls loops moves
CASES_FP := fma convert fmove
CASES_VEC := vaxpy vgather vmask vscalar vflight
CASES := $(CASES_INT) $(CASES_FP) $(CASES_VEC)
CASES_DIR := dv/tests/cases
CASES_COMMON := $(CASES_DIR)/grt_start.S $(CASES_DIR)/grt_cases.ld $(CASES_DIR)/grt_cases.h
RISCV_CC := riscv64-unknown-elf-gcc
RISCV_ARCH := -march=rv64gc -mabi=lp64d
RISCV_CFLAGS = $(RISCV_ARCH) -mcmodel=medany -O2 -Wall -Werror --specs=picolibc.specs \
  -nostartfiles -T $(CASES_DIR)/grt_cases.ld -Wl,--no-warn-rwx-segments
PYTHON ?= python3
# The spike package on PyPI ships its binary inside the riscv module
SPIKE = $(shell $(PYTHON) -c 'import importlib.util as u, os; s = u.find_spec("riscv"); \
  print(os.path.join(s.submodule_search_locations[0], "data", "bin", "spike") if s else "")' 2> /dev/null)
SPIKE_ISA := rv64gc
# Log the disassembly of every instruction too, since the trace converter reads it
SPIKE_FLAGS = --isa=$(SPIKE_ISA) -m0x80000000:0x100000 -l --log-commits
SPIKE_TIMEOUT ?= 60
# Vector cases, with VLEN in bits set through Spike's zvl extension
SPIKE_VLEN := 128
$(CASES_VEC:%=build/cases/%.elf): RISCV_ARCH := -march=rv64gcv -mabi=lp64d
$(CASES_VEC:%=build/cases/%.log): SPIKE_ISA := rv64gcv_zvl$(SPIKE_VLEN)b

.PHONY: cases
.PRECIOUS: build/cases/%.elf build/cases/%.log

cases:
	@$(SUBMAKE) -j$(JOBS) -k $(CASES:%=build/cases/%.trace)

build/cases/%.elf: $(CASES_DIR)/%.c $(CASES_COMMON)
	@mkdir -p $(@D)
	@echo "CC     $*"
	@$(RISCV_CC) $(RISCV_CFLAGS) -o $@ $(CASES_DIR)/grt_start.S $<

build/cases/%.elf: $(CASES_DIR)/%.S $(CASES_COMMON)
	@mkdir -p $(@D)
	@echo "CC     $*"
	@$(RISCV_CC) $(RISCV_CFLAGS) -o $@ $(CASES_DIR)/grt_start.S $<

# Keep no log of a failed run, so that the trace is never made from one
build/cases/%.log: build/cases/%.elf
	@echo "SPIKE  $*"
	@test -x "$(SPIKE)" || { echo "FAIL   $*: no spike binary, install the spike package with pip"; exit 1; }
	@rm -f $@
	@timeout $(SPIKE_TIMEOUT) $(SPIKE) $(SPIKE_FLAGS) --log=$@.part $< || { \
	  status=$$?; rm -f $@.part; echo "FAIL   $*: spike exit status $$status"; exit 1; }
	@mv $@.part $@

build/cases/%.trace: build/cases/%.log scripts/grt_spike_trace.py
	@rm -f $@
	@$(PYTHON) scripts/grt_spike_trace.py $< $@

clean:
	rm -rf build/logs build/results build/tb build/tb_vector build/sched_tb build/sched_tb_vector build/pair_tb build/pair_tb_vector build/free_tb build/free_tb_small build/mvelim_tb build/busy_tb build/wake_tb build/wake_vector_tb $(IQ_KINDS:%=build/iq_%) build/elab build/synth build/orfs build/sta build/mutants build/cases build/coverage build/formal_sim build/formal build/sched_formal_sim build/sched_formal build/area build/gls build/gls_sched build/model

# Coverage
# The test builds of the repository itself are instrumented, so make test writes the data and
# make coverage merges and checks it. Mutant copies build under build/mutants without it.
COVERAGE ?= $(if $(filter $(ROOT),$(CURDIR)),1,0)
COVERAGE_FLAGS = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/grt_coverage.vlt)
COVERAGE_DATA := build/coverage/data
COVERAGE_MIN := 90

# Checks whose data each build merges, one line per build
# The scheduler's scalar build takes its top-level tests and trace replays with the unit tests of
# its queue and of its wakeup and load units, leaving the queue tests of the vector build to that build.
IQ_VECTOR_TESTS := random_vec random_vmem
coverage_scalar_CHECKS := $(filter-out tbv.% sched.% schedv.% iq.% wake.% wakev.% sched_formal_sim.%,$(TEST_CHECKS))
coverage_vector_CHECKS := $(TBV_TESTS:%=tbv.%) $(BUSY_TESTS:%=busy.%)
coverage_sched_CHECKS = $(SCHED_TESTS:%=sched.%) $(foreach case,$(CASES_INT) $(CASES_FP),sched_replay.$(case)) \
  $(addprefix iq.,$(filter-out $(IQ_VECTOR_TESTS),$(IQ_TESTS))) $(WAKE_TESTS:%=wake.%)
# The scheduler's vector build takes its own top-level tests and vector trace replays with the unit
# tests of the vector queues and of the vector wakeup unit, which are built with GRT_VECTOR too.
coverage_sched_vector_CHECKS = $(SCHEDV_TESTS:%=schedv.%) $(CASES_VEC:%=schedv_replay.%) \
  $(IQ_VECTOR_TESTS:%=iq.%) $(WAKEV_TESTS:%=wakev.%)
COVERAGE_BUILDS = $(sort $(patsubst coverage_%_CHECKS,%,$(filter coverage_%_CHECKS,$(.VARIABLES))))
COVERAGE_CHECKS = $(sort $(foreach build,$(COVERAGE_BUILDS),$(coverage_$(build)_CHECKS)))

# Sources of the scheduler's checks, which read nothing of the rename block, and the files both share
# A change to one block's sources then reruns only that block's checks.
COVERAGE_SCHED_SOURCES := rtl/sched dv/sched dv/sched_unit
COVERAGE_SCHED_OTHER := dv/sched_formal dv/pair
COVERAGE_SHARED := rtl/grt_lint.vlt dv/grt_coverage.vlt

# Run the checks without current data, then merge and check every build
coverage:
	@rm -rf build/results/coverage
	@stale=$$(for check in $(COVERAGE_CHECKS); do \
	  data=$(COVERAGE_DATA)/$$check.dat; \
	  case $$check in \
	    sched.*|sched_replay.*|schedv.*|schedv_replay.*|iq.*|wake.*|wakev.*) \
	      sources="$(COVERAGE_SCHED_SOURCES) $(COVERAGE_SHARED)"; prune= ;; \
	    *) sources="rtl dv"; prune="$(foreach dir,$(COVERAGE_SCHED_SOURCES) $(COVERAGE_SCHED_OTHER),-path $(dir) -prune -o)" ;; \
	  esac; \
	  if [ ! -f $$data ] || [ -n "$$(find $$sources $$prune -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \
	    -o -name '*.vlt' \) -newer $$data -print | head -n 1)" ]; then \
	    echo test-$$check; fi; done); \
	if [ -n "$$stale" ]; then \
	  echo "running $$(echo $$stale | wc -w) checks without current coverage data"; \
	  $(SUBMAKE) -j$(JOBS) -Otarget COVERAGE=1 $$stale; fi
	@$(SUBMAKE) $(COVERAGE_BUILDS:%=coverage-report.%)
	@$(SUMMARY) coverage $(SUMMARY_END)

# Merge one build, write annotated sources, and count the figures of each unit
# grt_coverage.py writes one verdict per check, and exits with 2 on a missing file or an unparsed
# line, which fails the report check.
coverage-report.%:
	@mkdir -p build/coverage/$* build/logs build/results/coverage
	@rm -rf build/coverage/$*/annotated build/coverage/$*/report.txt
	@echo "COVERAGE $*"
	@present=; missing=; \
	for check in $(coverage_$*_CHECKS); do \
	  if [ -f $(COVERAGE_DATA)/$$check.dat ]; then present="$$present $(COVERAGE_DATA)/$$check.dat"; \
	  else case " $$KNOWN_ISSUES " in \
	    *" $$check "*) echo "no data from $$check (known issue)" ;; \
	    *) missing="$$missing $$check" ;; esac; fi; done; \
	$(CHECK) coverage coverage.$*.data -- sh -c 'echo "missing:$$1"; [ -z "$$1" ]' sh "$$missing"; \
	$(CHECK) coverage coverage.$*.merge -- sh -c 'verilator_coverage --write build/coverage/$*/merged.dat "$$@" \
	  && verilator_coverage --write-info build/coverage/$*/merged.info build/coverage/$*/merged.dat \
	  && verilator_coverage --annotate build/coverage/$*/annotated --annotate-min 1 build/coverage/$*/merged.dat' sh $$present
	@$(CHECK) coverage coverage.$*.report -- sh -c '$(PYTHON) scripts/grt_coverage.py --build $* --min $(COVERAGE_MIN) \
	  --summary build/logs/coverage.$*.merge.log --verdicts build/coverage/$*/report.txt build/coverage/$*/merged.dat; \
	  [ $$? -le 1 ] && [ -f build/coverage/$*/report.txt ]'
	@sed 's/^/       /' build/logs/coverage.$*.report.log
	@[ ! -f build/coverage/$*/report.txt ] || while read -r verdict name detail <&3; do \
	  $(CHECK) coverage $$name -- sh -c 'echo "$$2"; [ "$$1" = PASS ]' sh "$$verdict" "$$detail"; \
	done 3< build/coverage/$*/report.txt

# Formal proofs of the narrow configuration, each with a deliberate test bug that must fail it
FORMAL_PROOFS := tag_state tag_alloc map_recovery
# Groups of the k-induction proof, each proved with the others assumed
FORMAL_GROUPS := pipeline checkpoints maps stage2 free_list sharers invariants
FORMAL_JOBS ?= 6
FORMAL_TIMEOUT ?= 1200
FORMAL_DEEP_TIMEOUT ?= 3600
# These induction groups have no result within 45 minutes, and the 13-cycle bounded proof lies far past
# the 6 cycles that finish (see doc/formal.rst).
KNOWN_ISSUES += formal.maps formal.free_list formal.sharers formal.invariants formal.bounded

# Run both blocks' proofs in one pool of FORMAL_JOBS, the scheduler's first and its slowest of all
# (FORMAL_SLOW) at the head, so that no long proof starts last.
FORMAL_SLOW := progress wb
formal_sched_order = $(filter $(FORMAL_SLOW),$(SCHED_FORMAL_FAST)) $(filter-out $(FORMAL_SLOW),$(SCHED_FORMAL_FAST))

formal:
	@rm -rf build/results/formal
	@$(SUBMAKE) -j$(FORMAL_JOBS) -Otarget SCHED_FORMAL_RESULTS=formal \
	  $(foreach check,$(formal_sched_order),formal-sched-proof.$(check) formal-sched-bug.$(check)) \
	  $(FORMAL_PROOFS:%=formal-proof.%) $(FORMAL_PROOFS:%=formal-bug.%) formal-reach.walk_reach formal-proof.walk_late
	@$(SUMMARY) formal $(SUMMARY_END)

formal-deep:
	@rm -rf build/results/formal_deep
	@$(SUBMAKE) -j$(FORMAL_JOBS) -Otarget $(FORMAL_GROUPS:%=formal-deep-proof.%) formal-deep-proof.bounded
	@$(SUBMAKE) -j$(SCHED_FORMAL_JOBS) -Otarget SCHED_FORMAL_RESULTS=formal_deep \
	  $(SCHED_FORMAL_DEEP:%=formal-sched-proof.%) $(SCHED_FORMAL_DEEP_BUGS:%=formal-sched-bug.%)
	@$(SUMMARY) formal_deep $(SUMMARY_END)

formal-proof.%:
	@$(CHECK) formal formal.$* --timeout $(FORMAL_TIMEOUT) -- $(ROOT)/dv/formal/grt_formal.sh proof $*

formal-bug.%:
	@$(CHECK) formal formal.$*.test_bug --timeout $(FORMAL_TIMEOUT) -- $(ROOT)/dv/formal/grt_formal.sh bug $*

formal-reach.%:
	@$(CHECK) formal formal.$* --timeout $(FORMAL_TIMEOUT) -- $(ROOT)/dv/formal/grt_formal.sh reach $*

formal-deep-proof.%:
	@$(CHECK) formal_deep formal.$* --timeout $(FORMAL_DEEP_TIMEOUT) -- $(ROOT)/dv/formal/grt_formal.sh proof $*

# Formal proofs of the scheduler's small configuration (GRT_SCHED_SMALL), each with a deliberate test bug
# that must fail it. The proofs of SCHED_FORMAL_FAST take at most about three minutes each and join make
# formal. The bounded age proof, the deeper bounded proofs and the induction proofs of the other four
# properties take 15 minutes or more each and run in make formal-deep, together with the test bugs of the
# induction proofs that pass.
SCHED_FORMAL_PROPERTIES := track age wb wakeup progress
SCHED_FORMAL_FAST := track wb wakeup progress age_induction
SCHED_FORMAL_INDUCTION := track_induction wb_induction wakeup_induction progress_induction
SCHED_FORMAL_DEEP := age $(SCHED_FORMAL_PROPERTIES:%=%_deep) $(SCHED_FORMAL_INDUCTION)
SCHED_FORMAL_DEEP_BUGS := age wb_induction
SCHED_FORMAL_JOBS ?= 2
SCHED_FORMAL_RESULTS ?= formal_sched
# The induction steps of track and wakeup give no result within 40 and 50 minutes, and that of progress
# fails on l_producer_owner (see doc/formal.rst). The deeper wakeup, age and progress proofs gave no
# result in 15 to 19 minutes.
KNOWN_ISSUES += formal_sched.track_induction formal_sched.wakeup_induction formal_sched.progress_induction \
  formal_sched.wakeup_deep formal_sched.age_deep formal_sched.progress_deep

formal-sched:
	@rm -rf build/results/formal_sched
	@$(SUBMAKE) -j$(SCHED_FORMAL_JOBS) -Otarget $(SCHED_FORMAL_FAST:%=formal-sched-proof.%) \
	  $(SCHED_FORMAL_FAST:%=formal-sched-bug.%)
	@$(SUMMARY) formal_sched $(SUMMARY_END)

formal-sched-proof.%:
	@$(CHECK) $(SCHED_FORMAL_RESULTS) formal_sched.$* --timeout $(if $(filter $*,$(SCHED_FORMAL_DEEP)),$(FORMAL_DEEP_TIMEOUT),$(FORMAL_TIMEOUT)) \
	  -- $(ROOT)/dv/sched_formal/grt_sched_formal.sh proof $*

formal-sched-bug.%:
	@$(CHECK) $(SCHED_FORMAL_RESULTS) formal_sched.$*.test_bug \
	  --timeout $(if $(filter $*,$(SCHED_FORMAL_INDUCTION)),$(FORMAL_DEEP_TIMEOUT),$(FORMAL_TIMEOUT)) \
	  -- $(ROOT)/dv/sched_formal/grt_sched_formal.sh bug $*

# Murphi models of the scheduler's replay rules, outside CI
# Every model runs as written and once per deliberate fault, in a copy under build/model whose Fault
# constant is set. A copy passes only when its verifier fails with the message given for the fault.
MODELS := replay pipe
replay_FAULTS := arrival_cancel:1 skid_cancel:2 flush_older:3 redirect_line:4
replay_arrival_cancel_EXPECT := vector bit held past its mask cycle
replay_skid_cancel_EXPECT := completed micro-op consumed a cancelled value
replay_flush_older_EXPECT := liveness property .every micro-op completes or is squashed. violated
replay_redirect_line_EXPECT := confirmed wakeup for a value that is not real
pipe_FAULTS := bus_cancel:1 divider_confirm:2 divide_reservation:3 flush_record:4
pipe_bus_cancel_EXPECT := vector bit held past its mask cycle
pipe_divider_confirm_EXPECT := vector bit held past its mask cycle
pipe_divide_reservation_EXPECT := two (broadcasts|results) on one writeback port
pipe_flush_record_EXPECT := invariant .divider record and divider agree. failed
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
RUMUR := rumur --threads $(MODEL_THREADS)
MODEL_CC := cc -O2 -mcx16
MODEL_CHECKS = $(foreach model,$(MODELS),model-run.$(model) \
  $(foreach fault,$($(model)_FAULTS),model-fault.$(model).$(firstword $(subst :, ,$(fault)))))

model:
	@rm -rf build/results/model
	@command -v rumur > /dev/null || echo "rumur not found, install it with apt-get install -y rumur"
	@$(SUBMAKE) $(MODEL_CHECKS)
	@$(SUMMARY) model > build/logs/model.summary; status=$$?; sed 's/^model: //' build/logs/model.summary; exit $$status

# Generate and compile one verifier, given the model, the fault name and the Fault value
# A failed build removes the binary, so its check fails as not built.
model_build = mkdir -p build/model build/logs; echo "BUILD  model $(2)"; \
  { sed 's/^  Fault: 0;$$/  Fault: $(3);/' dv/model/grt_sched_$(1).m > build/model/$(2).m && \
    grep -q '^  Fault: $(3);$$' build/model/$(2).m && \
    $(RUMUR) --output build/model/$(2).c build/model/$(2).m && \
    $(MODEL_CC) -o build/model/$(2) build/model/$(2).c -lpthread; } > build/logs/build.model.$(2).log 2>&1 \
  || { rm -f build/model/$(2); echo "FAIL   build of model $(2), see build/logs/build.model.$(2).log"; }

# Print the first failure and the size and time of a run from its log
model_report = { grep -m 1 -E 'failed|deadlock|liveness .*(violated|fail)' build/logs/model.$(1).log; \
  grep -m 1 -E '^[[:space:]]*[0-9]+ states, ' build/logs/model.$(1).log; } | sed 's/^[[:space:]]*/       /'

model-run.%:
	@$(call model_build,$*,$*,0)
	@$(CHECK) model model.$* --expect '^[[:space:]]*No error found' --timeout $(MODEL_TIMEOUT) -- build/model/$*
	@$(call model_report,$*)

model-fault.%: MODEL = $(firstword $(subst ., ,$*))
model-fault.%: FAULT = $(word 2,$(subst ., ,$*))
model-fault.%:
	@$(call model_build,$(MODEL),$(MODEL)_$(FAULT),$(word 2,$(subst :, ,$(filter $(FAULT):%,$($(MODEL)_FAULTS)))))
	@$(CHECK) model model.$*.fault --expect '$($(MODEL)_$(FAULT)_EXPECT)' --timeout $(MODEL_TIMEOUT) -- \
	  sh -c 'test -x "$$1" && ! "$$1"' sh build/model/$(MODEL)_$(FAULT)
	@$(call model_report,$*.fault)
