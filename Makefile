# ============================================================================
# Makefile : lint, elab, test, coverage and CI for both builds
# ============================================================================
BUILD    ?= large
SEED     ?= 1
RAM      ?= array
ifeq ($(RAM),macro)
OUT      ?= build/$(BUILD)-macro
RAMFLAGS := +define+BXM_RAM_MACROS $(sort $(wildcard dv/macro/*.v))
else ifeq ($(RAM),array)
OUT      ?= build/$(BUILD)
else
$(error RAM must be array or macro)
endif
JOBS     ?= $(shell nproc)
PYTHON   ?= python3

# Benches that write their own vectors call python3, so the folder of
# PYTHON goes first on PATH
PYTHON_DIR := $(patsubst %/,%,$(dir $(shell command -v $(PYTHON) 2>/dev/null)))
export PATH := $(if $(PYTHON_DIR),$(PYTHON_DIR):)$(PATH)
TOP      := bxm_top
export TMPDIR ?= /tmp

# Verilator's C++ compiles go through ccache where it is installed
export OBJCACHE   ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(CURDIR)/build/ccache

ifeq ($(BUILD),large)
PARAMS   := LANES=64 AXI_DW=512 LOGN_MAX=14 LMAX=8 MAC_LANES=64
else ifeq ($(BUILD),small)
PARAMS   := LANES=16 AXI_DW=256 LOGN_MAX=13 LMAX=4 MAC_LANES=32
else ifeq ($(BUILD),reduced)
PARAMS   := LANES=16 AXI_DW=256 LOGN_MAX=12 LMAX=2 MAC_LANES=8 SPAD_DEPTH=12288 \
            CMD_LPS=32 UOP_DEPTH=2 UOP_TRACK=2
else
$(error BUILD must be large, small or reduced)
endif

GPARAMS  := $(addprefix -G,$(PARAMS))
SPARAMS  := $(addprefix -G ,$(PARAMS))

# Every simulation is built with line, branch and cover-point counters, so
# the runs of make test also give make coverage its data. COVERAGE=0 builds
# without them.
COVERAGE ?= 1
COVFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
TB_COVFLAGS := $(if $(filter 1,$(COVERAGE)),dv/tb/coverage.vlt)
VFLAGS   := --binary --timing --assert -j $(JOBS) -Irtl/include -Wno-fatal \
            --x-assign unique --x-initial unique $(COVFLAGS)
UNITS    := $(sort $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f)))
# Per-landing cases, plus the full cross with FULL=1, longest first by the
# seconds noted in the lists. A case with no time noted is placed first.
CASE_LISTS := dv/tb/cases_$(BUILD).txt $(if $(FULL),dv/tb/cases_$(BUILD)_full.txt)
CASES    := $(shell awk -F'[\#]' '{ split($$1, name, " "); split($$2, note, " "); \
              if (name[1] != "") print (note[1] ~ /^[0-9.]+$$/ ? note[1] : 1e9), name[1] }' \
              $(CASE_LISTS) | sort -g -r -s -k1,1 | cut -d" " -f2)
RESULTS  := $(OUT)/results.txt

.PHONY: all lint test test_full elab unit case model results coverage ci ci-large ci-small ci-formal \
        ci-mutants mutants sksc_full synth \
        synth-all pnr pnr-all pnr-supply synth-blocks stream2000 formal print-params clean FORCE

all: test

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped top
# ----------------------------------------------------------------------------
# The last line reads the top as synthesis does, with the RAM macros.
lint:
	verilator --lint-only -Wall -Irtl/include $(GPARAMS) -f rtl/bxm.f --top-module $(TOP)
	slang -q -Irtl/include $(SPARAMS) -f rtl/bxm.f --top $(TOP)
	slang -q -D SYNTHESIS -Irtl/include $(SPARAMS) -f rtl/bxm.f $(sort $(wildcard dv/macro/*.v)) --top $(TOP)

# ----------------------------------------------------------------------------
# Elab: Yosys reads the whole design, no latch, loop, undriven or multi-driven net
# ----------------------------------------------------------------------------
# Yosys defines SYNTHESIS, so the RAM wrappers tile macros, which stay black
# boxes with the ports of their models.
MACROS   := $(basename $(notdir $(sort $(wildcard dv/macro/fake*.v))))

# ELAB_WRAP_<build> goes in front of Yosys, for a memory cap or job queue,
# because the large build can pass 2 GB
ELAB_WRAP ?= $(ELAB_WRAP_$(BUILD))

elab:
	@mkdir -p $(OUT)
	$(ELAB_WRAP) yosys -q -l $(OUT)/elab.log -p "read_slang -Irtl/include $(SPARAMS) -f rtl/bxm.f \
	  $(sort $(wildcard dv/macro/*.v)) $(addprefix --blackboxed-module ,$(MACROS)) --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr; \
	  check -assert"

# ----------------------------------------------------------------------------
# One unit bench: make unit T=<name>
# ----------------------------------------------------------------------------
# A unit bench is compiled as one C++ file, which takes about a third less
# CPU time than one file per class for a model of this size. Most benches
# run for a few seconds and build at -O0. sksc and barrett run longer, and
# a ksw mutant that hangs runs to the bench's watchdog, so these build at
# -O1. The options are given to Verilator's own make, so make test, make
# mutants and a run by hand build a bench alike.
UNITS_O1  := sksc barrett ksw
UNIT_OPT   = $(if $(filter $(T),$(UNITS_O1)),OPT_FAST=-O1,OPT_FAST=-O0 OPT_GLOBAL=-O0)

unit:
	@test -n "$(T)" || (echo "usage: make unit T=<name>" && exit 2)
	@mkdir -p $(OUT)/unit
	@verilator $(VFLAGS) $(GPARAMS) -MAKEFLAGS "VM_PARALLEL_BUILDS=0 $(UNIT_OPT)" -f dv/unit/$(T)/files.f --top-module tb_$(T) \
	  -Mdir $(OUT)/unit/$(T) -o sim > $(OUT)/unit-$(T).build.log 2>&1 || \
	  (tail -30 $(OUT)/unit-$(T).build.log; exit 1)
	@cd $(OUT)/unit/$(T) && rm -f coverage.dat && ./sim +verilator+seed+$(SEED) +verilator+rand+reset+2 +seed=$(SEED) $(UNIT_ARGS) \
	  +outdir=$(CURDIR)/$(OUT)/unit/$(T) +python=$(PYTHON) > ../../unit-$(T).log 2>&1; rc=$$?; \
	  tail -3 ../../unit-$(T).log; grep -q "TEST PASSED" ../../unit-$(T).log && test $$rc -eq 0

# ----------------------------------------------------------------------------
# One top-level case: make case C=<name>, RAM=macro for the macro models
# ----------------------------------------------------------------------------
# Cycle targets of the requirements, doorbell to completion, and the lane-use
# floor during NTT phases. A case name ending in _rb runs the same job with
# reordered responses and backpressure, and one ending in _reorder_seed<k>
# with reordered responses only, on seed k.
TARGET_large_ctmul_n16384_l8    := +max_job_cycles=750000
TARGET_small_ctmul_n8192_l4     := +max_job_cycles=500000
TARGET_large_ctmul_n16384_l8_rb := $(TARGET_large_ctmul_n16384_l8)
TARGET_small_ctmul_n8192_l4_rb  := $(TARGET_small_ctmul_n8192_l4)
REORDER_SEEDS := 1 2 3
$(foreach seed,$(REORDER_SEEDS),\
  $(eval TARGET_large_ctmul_n16384_l8_reorder_seed$(seed) := $(TARGET_large_ctmul_n16384_l8))\
  $(eval TARGET_small_ctmul_n8192_l4_reorder_seed$(seed)  := $(TARGET_small_ctmul_n8192_l4)))

# The lane-use floor of the interface specification holds on every job that
# runs NTT phases, so every case runs with it unless its name matches a
# pattern below. Those run with +no_ntt_cycles, which fails if the NTT
# counters show any cycle, so an entry that goes stale fails.
LANE_FLOOR := 75

# Add, subtract, plaintext add and modulus drop run no transform
LANE_NONE  := add_n% sub_n% ptadd_n% moddrop_n%

# At t = 65,537 the job is refused for its noise budget before any compute
LANE_NONE  += ptmul_n%_l1 ctmul_n%_l1 ctmul_n%_l2

# Every job, valid or malformed, is an add, subtract, plaintext add or
# modulus drop
LANE_NONE  += slot_load_% two_in_flight dependent_other_ring barrier barrier_both_busy four_rings_irq \
              reset_mid_traffic soft_reset_mid_traffic reset_idle reset_in_soft_reset reset_slot_load \
              reset_write_back soft_reset_write_back r7_reset_first_access r7_soft_reset_first_access \
              r9_reordered_writes c1_result_is_operand c1_reused_result c2_shared_tag c3_wait_on_abort_% \
              c4_slot_reload ecc_single class_pairs_late class_pairs_order stream ring_wrap_max \
              cpl_rule_idle cpl_rule_overlap cpl_rule_pause cpl_rule_busy cpl_rule_bodies \
              reject_two_rings reject_near_completion reject_beside_job reject_cpl_bus reject_behind_wait \
              meet_fetch_order meet_doorbell_sweep meet_enable_clear meet_result_in_operands \
              meet_reject_overlap_barrier meet_reload_queued meet_load_during_load meet_reload_limbs \
              meet_body_stream_order meet_start_sweep meet_soft_reset_queue meet_ring_rebase \
              meet_write_read_same_cycle malformed_behind_long_job mal_range mal_range_last \
              mal_range_last_nmax mal_range_last_a_nmax mal_range_pt mal_crc mal_ecc mal_bus_% \
              mal_slot mal_noise mal_noise_edge mal_param_% mal_limbs_% mal_cmd_align mal_cmd_opcode \
              mal_cmd_reserved mal_cmd_word5 mal_cmd_high mal_cmd_unused_key mal_cmd_galois

# A rotation is refused at its command or header checks, before any compute,
# and every other job is an add, subtract, plaintext add or modulus drop
LANE_NONE  += mal_galois_% mal_cmd_key_overlap mal_cmd_key_overlap_hdr reject_limbs_l1 slot_and_galois \
              ring_wrap_min class_pairs meet_overlap_partial

# Register traffic alone, or rings of one-limb adds
LANE_NONE  += write_held_response ring_resize

LANE_RULE   = $(if $(filter $(LANE_NONE),$(C)),+no_ntt_cycles,+min_lane_use=$(LANE_FLOOR))

# A case name ending in _seed<k> runs on seed k whatever SEED says
CASE_SEED = $(or $(patsubst seed%,%,$(filter seed%,$(lastword $(subst _, ,$(C))))),$(SEED))

# A testbench without counters has its own folder, so COVERAGE=0 never
# leaves a binary that make coverage would take for a counted one.
# TB_WRAP_<build> goes in front of that build's testbench build, for a job
# queue or a memory cap.
TB       := $(OUT)/tb$(if $(COVFLAGS),,-plain)
TB_WRAP  ?= $(TB_WRAP_$(BUILD))

# Verilator otherwise joins its C++ files into one file per compile job.
# GCC at -Os takes more CPU time on a joined file than on its parts, and a
# joined file cannot be spread over several cores.
#
# GCC's partial redundancy elimination and code hoisting spend minutes on a
# few of the large evaluation functions and do not speed up the simulation,
# so both are turned off. This halves the compile time of the testbench.
TB_VFLAGS := --output-groups 0 -CFLAGS "-fno-tree-pre -fno-code-hoisting"

$(TB)/sim: $(wildcard rtl/*/*.v rtl/include/*.vh dv/tb/*.sv dv/tb/*.vlt dv/sva/*.sv dv/macro/*.v) rtl/bxm.f \
           dv/tb/files.f
	@mkdir -p $(TB) $(TIMES)
	$(call TIMED_CHECK,tb_build) $(TB_WRAP) verilator $(VFLAGS) $(TB_VFLAGS) $(GPARAMS) $(RAMFLAGS) $(TB_COVFLAGS) -f rtl/bxm.f -f dv/tb/files.f --top-module bxm_tb \
	  -Mdir $(TB) -o sim > $(OUT)/tb.build.log 2>&1 || (tail -30 $(OUT)/tb.build.log; exit 1)

case: $(TB)/sim
	@test -n "$(C)" || (echo "usage: make case C=<name>" && exit 2)
	@rm -rf $(OUT)/cases/$(C) && mkdir -p $(OUT)/cases/$(C)
	@PYTHONPATH=dv/model $(PYTHON) -m bxm_model.cases $(C) --build $(BUILD) --seed $(CASE_SEED) \
	  --out $(OUT)/cases/$(C) > $(OUT)/cases/$(C)/gen.log 2>&1 || (tail -20 $(OUT)/cases/$(C)/gen.log; exit 1)
	@$(TB)/sim +case=$(CURDIR)/$(OUT)/cases/$(C) +seed=$(CASE_SEED) +verilator+seed+$(CASE_SEED) \
	  +verilator+coverage+file+$(CURDIR)/$(OUT)/cases/$(C)/coverage.dat \
	  $(TARGET_$(BUILD)_$(C)) $(LANE_RULE) \
	  +verilator+rand+reset+2 > $(OUT)/cases/$(C)/sim.log 2>&1; rc=$$?; \
	  grep -E "^(butterfly lane use|LANE )" $(OUT)/cases/$(C)/sim.log; tail -3 $(OUT)/cases/$(C)/sim.log; \
	  if grep -q "TEST PASSED" $(OUT)/cases/$(C)/sim.log && test $$rc -eq 0; then top=PASS; else top=FAIL; fi; \
	  if grep -qx "LANE PASSED" $(OUT)/cases/$(C)/sim.log; then lane=PASS; else lane=FAIL; fi; \
	  echo "$$top $$lane" > $(OUT)/cases/$(C)/verdicts; test $$top$$lane = PASSPASS

# The 2,000-job stream runs only here, for both builds, because one run
# takes 35 to 50 CPU-minutes
STREAM_BUILDS ?= large small

stream2000:
	@status=0; for build in $(STREAM_BUILDS); do \
	  $(MAKE) --no-print-directory case C=stream2000 BUILD=$$build || status=1; done; exit $$status

# ----------------------------------------------------------------------------
# Test: model self-test, every unit bench and every listed case
# ----------------------------------------------------------------------------
# Every residue tuple of three primes below 2^10, about 18 minutes, built
# without coverage counters because make coverage does not read it
sksc_full:
	$(MAKE) --no-print-directory unit T=sksc UNIT_ARGS=+toy_full COVERAGE=0

model:
	PYTHONPATH=dv/model $(PYTHON) -m pytest -q dv/model

PAR      ?= $(JOBS)
MUTANT_WORKERS ?= $(shell echo $$(( ($(PAR) + 1) / 2 )))
RESDIR   := $(OUT)/results
VERDICT   = then echo "PASS $(1) $(BUILD)"; else echo "FAIL $(1) $(BUILD)"; fi > $(RESDIR)/$(1)

# Wall-clock and CPU seconds of one check, children included, kept in
# $(OUT)/times and listed costliest first in $(OUT)/times.txt
TIMES    := $(OUT)/times
TIMED_CHECK = mkdir -p $(TIMES) && /usr/bin/time -f "%e %U %S %M" -o $(TIMES)/$(1)

$(RESDIR)/lint: FORCE
	@mkdir -p $(RESDIR); if $(call TIMED_CHECK,lint) $(MAKE) --no-print-directory lint > $(OUT)/lint.log 2>&1; $(call VERDICT,lint)

$(RESDIR)/elab: FORCE
	@mkdir -p $(RESDIR); if $(call TIMED_CHECK,elab) $(MAKE) --no-print-directory elab > $(OUT)/elab.make.log 2>&1; $(call VERDICT,elab)

$(RESDIR)/model: FORCE
	@mkdir -p $(RESDIR); if $(call TIMED_CHECK,model) env PYTHONPATH=dv/model $(PYTHON) -m pytest -q dv/model > $(OUT)/model.log 2>&1; \
	  $(call VERDICT,model)

$(RESDIR)/unit_%: FORCE
	@mkdir -p $(RESDIR); if $(call TIMED_CHECK,unit_$*) $(MAKE) --no-print-directory unit T=$* JOBS=2 \
	  > $(OUT)/unit-$*.make.log 2>&1; \
	  $(call VERDICT,unit_$*)

# One run gives two checks, the data and cycle checks (top_) and the lane-use
# rule (lane_), from the verdicts that make case leaves
$(RESDIR)/top_%: $(TB)/sim FORCE
	@mkdir -p $(RESDIR); rm -f $(OUT)/cases/$*/verdicts; \
	  $(call TIMED_CHECK,top_$*) $(MAKE) --no-print-directory case C=$* > $(OUT)/case-$*.make.log 2>&1; \
	  set -- $$(cat $(OUT)/cases/$*/verdicts 2> /dev/null) FAIL FAIL; \
	  { echo "$$1 top_$* $(BUILD)"; echo "$$2 lane_$* $(BUILD)"; } > $@

FORCE:

# Unit benches run with the small build's checks, and test_full adds those
# of the large build. The model's self-test covers both builds and runs
# once, with the small build.
UNIT_CHECKS  := $(if $(FULL)$(filter small,$(BUILD)),$(addprefix $(RESDIR)/unit_,$(UNITS)))
MODEL_CHECK  := $(if $(filter small,$(BUILD)),$(RESDIR)/model)

# Every check of one build, PAR at a time, gathered into one file. The
# testbench build is started first because it is the longest single job.
# make ci clears RESULTS_JOBS, so both builds draw on its one job pool.
RESULTS_JOBS ?= -j $(PAR)

results:
	@rm -rf $(RESDIR) $(TIMES) && mkdir -p $(RESDIR) $(TIMES)
	@for list in $(CASE_LISTS); do test -f $$list || echo "FAIL $$list $(BUILD)" >> $(RESDIR)/case_lists; done
	@$(MAKE) --no-print-directory -k $(RESULTS_JOBS) $(TB)/sim $(RESDIR)/lint $(RESDIR)/elab $(MODEL_CHECK) \
	  $(UNIT_CHECKS) $(addprefix $(RESDIR)/top_,$(CASES)) > /dev/null 2>&1 || true
	@test -f $(RESDIR)/top_$(firstword $(CASES)) || echo "FAIL tb_build $(BUILD)" > $(RESDIR)/tb_build
	@cat $(RESDIR)/* > $(RESULTS)
	@for check in $(TIMES)/*; do tail -1 $$check | awk -v name=$${check##*/} \
	  '{ printf "%-36s %8.1f s wall %8.1f s CPU %6.0f MB\n", name, $$1, $$2 + $$3, $$4 / 1024 }'; done | sort -k5 -g -r > $(OUT)/times.txt

test: results
	@$(PYTHON) dv/summary.py dv/known_fail.txt $(RESULTS)

# The per-landing checks plus the full cross of operation sizes
test_full:
	@$(MAKE) --no-print-directory test FULL=1

# ----------------------------------------------------------------------------
# Coverage: merged from the last make test of each build
# ----------------------------------------------------------------------------
# Lines and branches of rtl/ and every cover point of dv/sva, from the
# coverage.dat of each unit bench and case that the results list.
# Exclusions and their reasons are kept in dv/coverage_exclude.txt.
COV_OUT    := build/coverage
COV_BUILDS ?= large small

coverage:
	@rm -f $(COV_OUT)/results.txt
	@$(PYTHON) dv/coverage.py $(COV_OUT) dv/coverage_exclude.txt $(addprefix build/,$(COV_BUILDS))

# ----------------------------------------------------------------------------
# CI: both builds, coverage, formal and mutants, with a time line per stage
# ----------------------------------------------------------------------------
# Wall-clock and CPU seconds of one stage, its child processes included
TIMED = /usr/bin/time -f "%e %U %S" -o build/stage-$(1).time $(2); rc=$$?; \
  tail -1 build/stage-$(1).time | awk '{ printf "stage $(1): %.0f s wall, %.0f s CPU\n", $$1, $$2 + $$3 }'

# Both builds, formal and the mutant table share one pool of PAR jobs, so
# the two testbench builds overlap and the stages run side by side. Each
# stage is timed on its own sub-make, which waits for all of its checks, so
# its line holds that stage's own CPU time. Coverage reads both builds and
# runs after them.
#
# A stage that ends without its results file, or fails without a FAIL
# line, adds one, so a missing target or a crash never reads as a pass.
#
# Each stage holds one slot of the pool, so with PAR=2 only two stages run
# at a time. The mutant table starts first because its rows run one after
# another on one worker there, and a build left to run alone at the end can
# still spread its cases over both cores.
CI_STAGES := mutants large small formal

ci:
	@mkdir -p build $(COV_OUT) build/formal
	@rm -f build/formal/results.txt build/mutants.txt
	@$(call TIMED,checks,$(MAKE) --no-print-directory -k -j $(PAR) $(addprefix ci-,$(CI_STAGES)))
	@$(call TIMED,coverage,$(MAKE) --no-print-directory coverage > build/coverage.log 2>&1); \
	  if [ ! -s $(COV_OUT)/results.txt ]; then echo "FAIL coverage_data coverage" > $(COV_OUT)/results.txt; fi
	@tail -1 build/mutants.log
	@for build in large small; do echo "costliest checks, $$build build:"; \
	  head -5 build/$$build/times.txt 2> /dev/null || echo "no times.txt for the $$build build"; done
	@$(PYTHON) dv/summary.py dv/known_fail.txt build/large/results.txt build/small/results.txt \
	  $(COV_OUT)/results.txt build/formal/results.txt build/mutants.txt

# Stages of make ci
ci-large ci-small: ci-%:
	@$(call TIMED,$*,$(MAKE) --no-print-directory BUILD=$* results RESULTS_JOBS=)

ci-formal:
	@$(call TIMED,formal,$(MAKE) --no-print-directory formal FORMAL_JOBS= > build/formal.log 2>&1); \
	  if [ $$rc -ne 0 -o ! -s build/formal/results.txt ] && ! grep -qs '^FAIL' build/formal/results.txt; then \
	    echo "FAIL formal formal" >> build/formal/results.txt; fi

ci-mutants:
	@$(call TIMED,mutants,$(MAKE) --no-print-directory mutants > build/mutants.log 2>&1); \
	  if [ $$rc -eq 0 ]; then echo "PASS mutants small"; else echo "FAIL mutants small"; fi > build/mutants.txt

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run against its test on a copy
# ----------------------------------------------------------------------------
MUTANT_UNITS := regs dma check spad mmul bconv sksc ksw auto ntt cmd

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_WORKERS) small $(MUTANT_UNITS)

# ----------------------------------------------------------------------------
# Formal: SymbiYosys proofs of dv/formal, each with its cover task
# ----------------------------------------------------------------------------
# A proof passes only when every task of its .sby file reports PASS within
# FORMAL_LIMIT seconds of wall-clock time. A missing tool, an error, an
# undecided engine or a time-out is a FAIL. The CPU seconds are the sum of
# the process times that SymbiYosys reports for the tasks of a proof.
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))
FORMAL_OUT    := build/formal
FORMAL_LIMIT  ?= 600
FORMAL_PAR    ?= 3

# make ci clears FORMAL_JOBS, so the proofs take their slots from its pool and
# never share a core with more jobs than PAR allows
FORMAL_JOBS   ?= -j $(FORMAL_PAR)

$(FORMAL_OUT)/%.verdict: FORCE
	@mkdir -p $(FORMAL_OUT) && rm -rf $(FORMAL_OUT)/$*_* $@
	@start=$$(date +%s); \
	if timeout $(FORMAL_LIMIT) sby -j 1 -f dv/formal/$*.sby --prefix $(FORMAL_OUT)/$* \
	  > $(FORMAL_OUT)/$*.log 2>&1 && \
	  ! grep -q "DONE (\(FAIL\|ERROR\|UNKNOWN\|TIMEOUT\)" $(FORMAL_OUT)/$*.log && \
	  grep -q "DONE (PASS" $(FORMAL_OUT)/$*.log; \
	then verdict=PASS; else verdict=FAIL; fi; \
	cpu=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$$/\1/p' $(FORMAL_OUT)/$*.log | \
	  awk '{ total += $$1 } END { print total + 0 }'); \
	printf "%-8s %-4s %5d s wall %5d s CPU\n" $* $$verdict $$(( $$(date +%s) - start )) $$cpu; \
	echo "$$verdict formal_$* formal" > $@

formal:
	@rm -f $(FORMAL_OUT)/results.txt && mkdir -p $(FORMAL_OUT)
	@test -n "$(FORMAL_PROOFS)" || { echo "FAIL formal_proofs formal" > $(FORMAL_OUT)/results.txt; exit 1; }
	@$(MAKE) --no-print-directory $(FORMAL_JOBS) $(addprefix $(FORMAL_OUT)/,$(addsuffix .verdict,$(FORMAL_PROOFS)))
	@cat $(addprefix $(FORMAL_OUT)/,$(addsuffix .verdict,$(FORMAL_PROOFS))) > $(FORMAL_OUT)/results.txt
	@! grep -q "^FAIL" $(FORMAL_OUT)/results.txt

# ----------------------------------------------------------------------------
# Synthesis: make synth BUILD=large|small, or synth-all for both
# ----------------------------------------------------------------------------
# Each unit is synthesized alone at full size and timed at the slow corner, one
# at a time, so the peak memory is the largest unit's. The lane leaves have no
# build parameter, so they are built once for every build, in
# build/syn/leaves. They go first, because every unit that holds lanes is
# timed against the timing model and abstract that each leaf writes, and a
# later run of SYN_UNITS=<unit> reuses them. SYN_LEAF_VIEW=netlist links one
# copy of the leaf netlist per lane instead, which only the small build fits.
# syn/report.py prints the table and fails on a missing or unparsed report.
FLOW_HOME     ?= /opt/orfs/flow
# The leaf list is the one syn/config.mk lays out as blocks
LAYOUT_LEAVES := $(shell sed -n 's/^LAYOUT_LEAVES *:= *//p' syn/config.mk)
SYN_LEAVES    ?= $(LAYOUT_LEAVES)
SYN_UNITS     ?= $(SYN_LEAVES) regs cmd dma check spad ntt mmul bconv sksc ksw auto
SYN_CORES     ?= 4
SYN_LEAF_VIEW ?= model
SYN_OUT       := $(CURDIR)/build/syn/$(BUILD)
SYN_LEAF_OUT  := $(CURDIR)/build/syn/leaves
SYN_FLOW       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$$out LEAF_HOME=$(SYN_LEAF_OUT) \
                 BUILD=$(BUILD) NUM_CORES=$(SYN_CORES) UNIT=$$unit LEAVES="$(SYN_LEAVES)" \
                 LEAF_VIEW=$(SYN_LEAF_VIEW)

# Netlist of one unit or leaf, as the flow's synthesis step writes it
SYN_NET        = $(if $(filter $(1),$(SYN_LEAVES)),$(SYN_LEAF_OUT)/results/asap7/bxm_$(1),$\
                 $(SYN_OUT)/results/asap7/bxm_$(BUILD)_$(1))/base/1_2_yosys.v

synth:
	@mkdir -p $(SYN_OUT) $(SYN_LEAF_OUT)
	@for unit in $(SYN_UNITS); do \
	  echo "synth $(BUILD) $$unit"; \
	  case " $(SYN_LEAVES) " in \
	    *" $$unit "*) out=$(SYN_LEAF_OUT); name=bxm_$$unit ;; \
	    *) out=$(SYN_OUT); name=bxm_$(BUILD)_$$unit ;; \
	  esac; \
	  rm -rf $$out/*/asap7/$$name $$out/$$unit.*; \
	  /usr/bin/time -v -o $$out/$$unit.time $(SYN_FLOW) $$out/results/asap7/$$name/base/1_2_yosys.v \
	    > $$out/$$unit.log 2>&1 && \
	  /usr/bin/time -v -o $$out/$$unit.sta.time $(SYN_FLOW) run \
	    RUN_SCRIPT=$(CURDIR)/syn/sta.tcl > $$out/$$unit.sta.log 2>&1 || \
	  { echo "FAIL synth $(BUILD) $$unit, see $$out/$$unit.log and $$unit.sta.log"; tail -5 $$out/$$unit.log; }; \
	done
	@$(PYTHON) syn/report.py $(SYN_OUT) $(SYN_LEAF_OUT) $(filter $(SYN_LEAVES),$(SYN_UNITS)) -- \
	  $(filter-out $(SYN_LEAVES),$(SYN_UNITS))

synth-all:
	@$(MAKE) --no-print-directory BUILD=small synth
	@$(MAKE) --no-print-directory BUILD=large synth

# ----------------------------------------------------------------------------
# Equivalence: make gl-equiv, each lane leaf or block netlist against its RTL
# ----------------------------------------------------------------------------
# syn/equiv.sh proves one module with cec, or with dsec where it leaves
# flip-flops as registers, and writes its PASS or FAIL line.
# By default it proves the lane leaves of make synth. EQUIV_UNIT=<units>
# proves instead the blocks and the parent of each unit from
# make synth-blocks at BUILD, each at the parameters in its run's params.txt
# and with the blocks it places as black boxes. The flow's first synthesis
# step reads the RTL for each proof, as it did for the netlist, in a run
# folder of its own. EQUIV_NETLISTS names a folder of bxm_<module>.v files
# in place of the netlists. EQUIV_WRAP goes in front of each proof, for a
# job queue or a memory cap.
.PHONY: gl-equiv

EQUIV_UNIT     ?=
EQUIV_LEAVES   ?= $(SYN_LEAVES)
EQUIV_NETLISTS ?=
EQUIV_SECONDS  ?= 900
EQUIV_WRAP     ?=
EQUIV_OUT      := $(CURDIR)/build/equiv
EQUIV_NAMES     = $(if $(EQUIV_UNIT),$(foreach unit,$(EQUIV_UNIT),$\
                    $(filter-out $(SYN_LEAVES),$(call BLOCK_TREE,$(unit))) $(unit)),$(EQUIV_LEAVES))
EQUIV_RESULTS   = $(EQUIV_OUT)/results$(if $(EQUIV_UNIT),-$(BUILD)-$(subst $(eval) ,+,$(strip $(EQUIV_UNIT)))).txt
EQUIV_NET       = $(if $(EQUIV_NETLISTS),$(EQUIV_NETLISTS)/bxm_$(1).v,$\
                    $(if $(EQUIV_UNIT),$(call BLOCK_NET,$(1)),$(call SYN_NET,$(1))))

# Name, netlist, folder, flow run name, parameter file and black boxes of
# one proof. A leaf is read as make synth reads it, and a block or parent as
# make synth-blocks does.
EQUIV_RUN       = $(1):$(call EQUIV_NET,$(1)):$(EQUIV_OUT)/$(if $(EQUIV_UNIT),$(BUILD)_)$(1):$\
                  bxm_$(if $(EQUIV_UNIT),$(BUILD)_)$(1):$(if $(EQUIV_UNIT),$(BLOCK_OUT)/$(BUILD)_$(1)/params.txt):$\
                  $(subst $(eval) ,+,$(addprefix bxm_,$(call BLOCK_LIST,$(1))))
EQUIV_READ      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                  WORK_HOME=$$3/flow BUILD=$(BUILD) UNIT=$$1 $\
                  $(if $(EQUIV_UNIT),LAYOUT=1 VERILOG_TOP_PARAMS="$$(cat $$5)",LEAVES="$(SYN_LEAVES)") \
                  $$3/flow/results/asap7/$$4/base/1_1_yosys_canonicalize.rtlil

gl-equiv:
	@mkdir -p $(EQUIV_OUT)
	@for run in $(foreach name,$(EQUIV_NAMES),$(call EQUIV_RUN,$(name))); do \
	  IFS=:; set -- $$run; IFS=' '; rm -rf $$3/result.txt $$3/flow; mkdir -p $$3; \
	  if [ -n "$$5" ] && [ ! -f "$$5" ]; then echo "FAIL equiv $$1 no parameter file $$5"; continue; fi; \
	  $(EQUIV_READ) > $$3/read.log 2>&1 || { echo "FAIL equiv $$1 RTL not read, see $$3/read.log"; continue; }; \
	  $(EQUIV_WRAP) syn/equiv.sh $$1 $$3/flow/results/asap7/$$4/base/1_1_yosys_canonicalize.rtlil $$2 $$3 \
	    $(EQUIV_SECONDS) "$$(echo $$6 | tr + ' ')" > /dev/null; \
	  cat $$3/result.txt 2> /dev/null || echo "FAIL equiv $$1 no result"; \
	done | tee $(EQUIV_RESULTS)
	@test $$(grep -c "^PASS" $(EQUIV_RESULTS)) -eq $(words $(EQUIV_NAMES))

# ----------------------------------------------------------------------------
# Gate level: make gl GL_UNIT=<unit>, the unit's netlist in the top level
# ----------------------------------------------------------------------------
# The netlists of the units in GL_UNIT (make synth, or a layout's final
# netlists in GL_NETLIST, in the same order) and of their lane leaves replace
# their RTL. GL_BLOCKS=1 takes a split unit as make synth-blocks leaves it,
# a parent netlist with its blocks as black boxes and one netlist per block.
# gl-reset starts the top level from X in Icarus and checks that the control
# outputs are known after reset. gl-build builds the top-level
# testbench with Verilator, and gl-case runs each case of GL_CASE on it.
# gl-all runs the groups of GL_RUNS, each at its own build, with the units
# of a group joined by +, an optional GL_LANES after a second colon and an
# optional blocks after a third, for GL_BLOCKS=1.
# GL_WRAP prefixes the Verilator build, for a job queue.
.PHONY: gl gl-reset gl-build gl-case gl-prep gl-all

ASAP7_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_UNIT     ?= check
GL_NAME      = $(subst $(eval) ,+,$(strip $(GL_UNIT)))
GL_BLOCKS   ?=
GL_NETLIST  ?= $(foreach unit,$(GL_UNIT),$(if $(GL_BLOCKS),$(call BLOCK_NET,$(unit)),$(call SYN_NET,$(unit))))
GL_LANES    ?=
GL_OUT       = $(CURDIR)/build/gl/$(BUILD)-$(GL_NAME)$(if $(GL_BLOCKS),-blocks)$(if $(GL_LANES),-lanes$(GL_LANES))

# Verilator gives every cell instance its own scope, so the reduced units
# are built one at a time. bxm_mmul alone with 16 lane netlists took the
# build past 5 GB, so the larger lane units run with one lane of each leaf
# as a netlist.
GL_RUNS     ?= check+regs:small spad:reduced::blocks mmul:reduced:1 ksw:reduced:1 auto:reduced::blocks \
               bconv:reduced sksc:reduced:1 cmd:reduced::blocks dma:reduced::blocks ntt:reduced:1
GL_RUN_OUT   = build/gl/$(word 2,$(1))-$(word 1,$(1))$(if $(filter blocks,$(1)),-blocks)$\
               $(if $(filter-out blocks,$(word 3,$(1))),-lanes$(word 3,$(1)))

GL_WRAP     ?=
GL_JOBS     ?= 2
GL_OPT      ?= -O1

# The gate-level testbench is built without coverage counters, which would
# count every cell instance, and with the generated C++ split into small
# files at GL_OPT, because the netlist's code is large and runs briefly.
# Flops and undriven bits start random, so reset has to clear them.
# Verilator writes the C++ and exits before the compile starts, because
# with --build it stays resident at its peak beside the compile jobs.
GL_VFLAGS   := --main --exe --timing --assert -j $(GL_JOBS) -Irtl/include -Wno-fatal \
               --x-assign unique --x-initial unique --output-split 20000 --output-split-cfuncs 2000
GL_CFLAGS   := -j $(GL_JOBS) $(foreach opt,OPT_FAST OPT_SLOW OPT_GLOBAL,$(opt)=$(GL_OPT))

# Lane leaves and blocks, black boxes in the netlists that place them. The
# leaves are those of the units' block trees in syn/config.mk. Each block's
# run folder holds the parameters it was synthesized with.
GL_TREE          = $(sort $(foreach unit,$(GL_UNIT),$(call BLOCK_TREE,$(unit))))
GL_LEAVES        = $(filter $(SYN_LEAVES),$(GL_TREE))
GL_LEAF_NETLISTS ?= $(foreach leaf,$(GL_LEAVES),$(call SYN_NET,$(leaf)))
GL_BLOCK_LIST    = $(if $(GL_BLOCKS),$(filter-out $(SYN_LEAVES),$(GL_TREE)))
GL_BLOCK_NETLISTS ?= $(foreach block,$(GL_BLOCK_LIST),$(call BLOCK_NET,$(block)))
GL_BLOCK_PARAMS  ?= $(foreach block,$(GL_BLOCK_LIST),$(BLOCK_OUT)/$(BUILD)_$(block)/params.txt)
GL_BLOCK_MODULES = $(addprefix bxm_,$(GL_BLOCK_LIST))

# A case in which the unit does work
GL_CASE_regs  := stream
GL_CASE_cmd   := stream
GL_CASE_dma   := stream
GL_CASE_check := stream
GL_CASE_auto  := rotate_n4096_l2
GL_CASE_ksw   := rotate_n4096_l2
GL_CASE       ?= $(sort $(foreach unit,$(GL_UNIT),$(or $(GL_CASE_$(unit)),ctmul_n4096_l2_t257)))

# The platform's flip-flops are sequential UDPs, so Verilator reads the
# combinational cell files with their UDPs defined away and takes its
# flip-flops from dv/gl/bxm_gl_cells.v.
GL_UDPS     := altos_dff altos_dff_err altos_dff_r altos_dff_r_err altos_dff_s altos_dff_s_err \
               altos_dff_sr_0 altos_dff_sr_1 altos_dff_sr_err altos_latch altos_latch_r \
               altos_latch_s altos_latch_sr_0 altos_latch_sr_1
GL_UDP_OFF  := $(foreach udp,$(GL_UDPS),+define+_udp_def_$(udp)$(if $(filter %_0 %_1,$(udp)),,_))
GL_COMB     := $(filter-out %SEQ_RVT_TT_220101.v,$(wildcard $(ASAP7_CELLS)/*RVT*.v))
GL_MACROS   := $(sort $(wildcard dv/macro/*.v))

# Each unit's netlist gets its parameter names declared, so the top level's
# overrides find them, and its RTL file is left out. The leaf and block
# netlists are renamed with a _gl suffix, and so are their instances in the
# netlists that place them, whose parameter lists are dropped. A leaf was
# synthesized at its defaults and a block with the parameters of its
# instances, which blocks.txt lists and gl-prep compares with the block's
# own run. Other units keep their RTL lanes and blocks.
GL_LEAF_MODULES = $(addprefix bxm_,$(GL_LEAVES))

# GL_LANES=<n> gives the leaf netlist to the first n instances of each leaf
# in each netlist, in netlist order, and the rest keep the leaf's RTL. Every
# block instance takes its netlist. Yosys lists every parameter of a black
# box, local ones too, so an RTL instance keeps only those its module
# declares. lanes.txt names the form of every instance.
GL_LEAF_PARAMS  = $(foreach leaf,$(GL_LEAF_MODULES),$(addprefix $(leaf).,$(shell \
                    grep -ho 'parameter [A-Z_0-9]*' $(filter %/$(leaf).v,$(file < rtl/bxm.f)) | cut -d' ' -f2)))

# Substitution in one netlist, $(1) its module and $(2) the parameter names
# to declare
GL_SUBST     = awk -v params="$(2)" -v leaves="$(GL_LEAF_MODULES)" -v blocks="$(GL_BLOCK_MODULES)" \
                 -v lanes="$(GL_LANES)" -v unit=$(1) -v declared="$(GL_LEAF_PARAMS)" \
                 -v record=$(GL_OUT)/lanes.txt -v found=$(GL_OUT)/blocks.txt ' \
  BEGIN { count = split(leaves, name, " "); for (i = 1; i <= count; i++) leaf[name[i]] = 1; \
    count = split(blocks, name, " "); for (i = 1; i <= count; i++) { leaf[name[i]] = 1; block[name[i]] = 1 }; \
    count = split(declared, name, " "); for (i = 1; i <= count; i++) known[name[i]] = 1 } \
  function netlist(instance) { gate = (type in block) || lanes == "" || taken[type] < lanes; taken[type] += gate; \
    print unit, instance, type, (gate ? "netlist" : "rtl") >> record; \
    if (type in block) print type, instance, given >> found; return gate } \
  skip && /^ *\) / { if (netlist($$2)) { sub(/^ *\) /, "  " type "_gl "); print } \
    else { print "  " type " \#("; for (i = 1; i <= kept; i++) print value[i] (i < kept ? "," : ""); print }; \
    skip = 0; next } \
  skip { line = $$0; sub(/,$$/, "", line); key = line; sub(/^ *\./, "", key); sub(/\(.*/, "", key); \
    setting = line; sub(/^ *\.[A-Za-z_0-9]*\(/, "", setting); sub(/\) *$$/, "", setting); \
    given = given " " key "=" setting; if ((type "." key) in known) value[++kept] = line; next } \
  ($$1 in leaf) && $$2 == "\#(" { type = $$1; skip = 1; kept = 0; given = ""; next } \
  ($$1 in leaf) { type = $$1; given = ""; if (netlist($$2)) sub($$1, $$1 "_gl") } \
  { print } \
  !done && /^module / { header = 1 } \
  header && /\);[ \t]*$$/ { count = split(params, name, " "); \
    for (i = 1; i <= count; i++) print "  parameter " name[i] " = 0;"; header = 0; done = 1 }'

# Every instance of block $(1) has the parameters of $(2), the block's run.
# Netlist constants may be binary, octal, decimal or hex.
GL_BLOCK_CHECK = awk -v module=$(1) ' \
  function number(text,  base, digits, result, i) { gsub(/[ _]/, "", text); \
    if (text !~ /'"'"'/) { base = 10; digits = text } \
    else { sub(/^[0-9]*'"'"'[sS]?/, "", text); base = index("bodh", tolower(substr(text, 1, 1))); \
      base = base == 1 ? 2 : base == 2 ? 8 : base == 3 ? 10 : 16; digits = substr(text, 2) } \
    if (digits ~ /^-/) return -number(substr(digits, 2)); \
    for (i = 1; i <= length(digits); i++) result = result * base + index("0123456789abcdef", tolower(substr(digits, i, 1))) - 1; \
    return result } \
  FILENAME == ARGV[1] { for (i = 1; i < NF; i += 2) want[$$i] = $$(i + 1); next } \
  $$1 == module { seen++; delete have; for (i = 3; i <= NF; i++) { split($$i, pair, "="); have[pair[1]] = pair[2] }; \
    for (key in want) if (!(key in have) || number(have[key]) != number(want[key])) { \
      print "FAIL " module " " $$2 ": " key " is " (key in have ? have[key] : "not set") ", block run has " want[key]; bad = 1 } } \
  END { if (!seen) { print "FAIL no instance of " module; bad = 1 } exit bad }' $(2) $(GL_OUT)/blocks.txt

# The units' bound checkers are left out, and so are the top level's cover
# points, which read bxm_cmd's internal state and are not counted here.
# bxm_uop_port_sva stays bound to each unit, netlist or not, because it
# reads only the unit's ports.
# The scratchpad hooks of the testbench reach into the RTL bank wrappers,
# which the bxm_spad netlist has flattened, so its build leaves them out.
GL_DEFINES   = $(if $(filter spad,$(GL_UNIT)),+define+BXM_GL_SPAD)

# CPU seconds, wall-clock time and largest process of one step
GL_TIME      = awk -F': ' -v step="$(1)" '/User time/ { cpu += $$2 } /System time/ { cpu += $$2 } \
                 /Elapsed/ { wall = $$2 } /Maximum resident/ { mem = $$2 / 1048576 } \
                 END { printf "gl_%s $(GL_NAME) $(BUILD): %.0f CPU-s, %s wall, %.2f GB\n", step, cpu, wall, mem }' \
                 $(2) | tee -a $(GL_OUT)/times.txt

gl-prep:
	@test $(words $(GL_UNIT)) -eq $(words $(GL_NETLIST)) || { echo "FAIL one netlist per unit: $(GL_NETLIST)"; exit 1; }
	@test $(words $(GL_BLOCK_LIST)) -eq $(words $(GL_BLOCK_NETLISTS)) -a \
	  $(words $(GL_BLOCK_LIST)) -eq $(words $(GL_BLOCK_PARAMS)) || \
	  { echo "FAIL one netlist and one parameter file per block of $(GL_BLOCK_LIST)"; exit 1; }
	@for file in $(GL_NETLIST) $(GL_BLOCK_NETLISTS) $(GL_BLOCK_PARAMS) $(GL_LEAF_NETLISTS); do \
	  test -f $$file || { echo "FAIL no netlist or parameter file $$file"; exit 1; }; done
	@test -d $(ASAP7_CELLS) || { echo "FAIL no ASAP7 cell models in $(ASAP7_CELLS)"; exit 1; }
	@mkdir -p $(GL_OUT) && cd $(GL_OUT) && rm -rf netlist.v netlists.txt lanes.txt blocks.txt results.txt times.txt case-*

# Unit netlists, then block netlists under their _gl names
	@set -- $(GL_NETLIST); for unit in $(GL_UNIT); do \
	  params=$$(grep -ho 'parameter [A-Z_0-9]*' rtl/*/bxm_$$unit.v | cut -d' ' -f2 | sort -u | tr '\n' ' '); \
	  $(call GL_SUBST,bxm_$$unit,$$params) $$1 >> $(GL_OUT)/netlist.v; shift; done
	@set -- $(GL_BLOCK_NETLISTS); for block in $(GL_BLOCK_LIST); do \
	  $(call GL_SUBST,bxm_$$block,) $$1 | sed 's/^module \(bxm_[a-z_0-9]*\)(/module \1_gl(/' \
	    >> $(GL_OUT)/netlist.v; shift; done
	@! grep -E '^ +bxm_[a-z_0-9]+ ' $(GL_OUT)/netlist.v | grep -v '_gl ' \
	  $(if $(GL_LANES),| grep -v -E '^ +($(subst $(eval) ,|,$(strip $(GL_LEAF_MODULES)))) ') \
	  | sort -u | sed 's/^ */FAIL instance without a netlist: /' | grep .
	@test ! -f $(GL_OUT)/lanes.txt || awk '{ total[$$1 " " $$3]++; gate[$$1 " " $$3] += $$4 == "netlist" } \
	  END { for (key in total) print key ": " gate[key] " of " total[key] " as netlist" }' $(GL_OUT)/lanes.txt | sort
	@set -- $(GL_BLOCK_PARAMS); status=0; for block in $(GL_BLOCK_LIST); do \
	  $(call GL_BLOCK_CHECK,bxm_$$block,$$1) || status=1; shift; done; exit $$status

# Leaf netlists, and no module defined twice or also left in the RTL
	@for net in $(GL_LEAF_NETLISTS); do \
	  sed 's/^module \(bxm_[a-z_0-9]*\)(/module \1_gl(/' $$net >> $(GL_OUT)/netlist.v; done
	@for net in $(GL_NETLIST) $(GL_BLOCK_NETLISTS) $(GL_LEAF_NETLISTS); do \
	  echo "$$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $$net | tr '\n' ' ')$$net"; done | tee $(GL_OUT)/netlists.txt
	@grep -v -E "/bxm_($(subst +,|,$(GL_NAME)))\.v$$" rtl/bxm.f > $(GL_OUT)/rtl.f
	@{ sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(GL_OUT)/netlist.v; \
	  sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $$(grep '\.v$$' $(GL_OUT)/rtl.f) | sort -u; } \
	  | sort | uniq -d | sed 's/^/FAIL module defined twice: /' | { ! grep .; }
	@grep -v -E -e "dv/sva/bxm_($(subst +,|,$(GL_NAME)))(_[a-z]+)?_sva\.sv" -e dv/sva/bxm_top_cover.sv \
	  dv/tb/files.f > $(GL_OUT)/tb.f
	@echo "$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl dv syn Makefile || echo -modified)" \
	  > $(GL_OUT)/commit.txt

gl-reset: $(if $(GL_PREPARED),,gl-prep)
	@rm -f $(GL_OUT)/reset.vvp $(GL_OUT)/reset.log
	@/usr/bin/time -v -o $(GL_OUT)/reset.build.time iverilog -g2012 -Irtl/include -o $(GL_OUT)/reset.vvp \
	  -s bxm_gl_reset_tb $(addprefix -Pbxm_gl_reset_tb.,$(PARAMS)) -f $(GL_OUT)/rtl.f $(GL_OUT)/netlist.v \
	  $(wildcard $(ASAP7_CELLS)/*RVT*.v) $(ASAP7_CELLS)/empty.v $(GL_MACROS) dv/gl/bxm_gl_reset_tb.v \
	  > $(GL_OUT)/reset.build.log 2>&1 || { tail -20 $(GL_OUT)/reset.build.log; \
	  echo "FAIL gl_reset $(GL_NAME) $(BUILD)" | tee -a $(GL_OUT)/results.txt; exit 1; }
	@$(call GL_TIME,reset_build,$(GL_OUT)/reset.build.time)
	@/usr/bin/time -v -o $(GL_OUT)/reset.time vvp -n $(GL_OUT)/reset.vvp > $(GL_OUT)/reset.log 2>&1; \
	  $(call GL_TIME,reset,$(GL_OUT)/reset.time); grep -v "^reads" $(GL_OUT)/reset.log | tail -4; \
	  if grep -q "TEST PASSED" $(GL_OUT)/reset.log; then echo "PASS gl_reset $(GL_NAME) $(BUILD)"; \
	  else echo "FAIL gl_reset $(GL_NAME) $(BUILD)"; fi | tee -a $(GL_OUT)/results.txt; \
	  grep -q "TEST PASSED" $(GL_OUT)/reset.log

gl-build: $(if $(GL_PREPARED),,gl-prep)
	@rm -rf $(GL_OUT)/tb
	@$(GL_WRAP) /usr/bin/time -v -o $(GL_OUT)/tb.build.time sh -c ' \
	  verilator $(GL_VFLAGS) $(GPARAMS) $(GL_DEFINES) --timescale 1ns/1ps -Wno-SPECIFYIGN $(GL_UDP_OFF) \
	  -f $(GL_OUT)/rtl.f $(GL_OUT)/netlist.v $(GL_COMB) $(ASAP7_CELLS)/empty.v dv/gl/bxm_gl_cells.v \
	  $(GL_MACROS) -f $(GL_OUT)/tb.f --top-module bxm_tb -Mdir $(GL_OUT)/tb -o sim && \
	  $(MAKE) --no-print-directory -C $(GL_OUT)/tb -f Vbxm_tb.mk $(GL_CFLAGS) sim' \
	  > $(GL_OUT)/tb.build.log 2>&1 || (tail -30 $(GL_OUT)/tb.build.log; echo "FAIL gl_build $(GL_NAME) $(BUILD)" \
	  | tee -a $(GL_OUT)/results.txt; exit 1)
	@$(call GL_TIME,build,$(GL_OUT)/tb.build.time)

gl-case: $(if $(GL_BUILT),,gl-build)
	@status=0; for case in $(GL_CASE); do \
	  dir=$(GL_OUT)/case-$$case; rm -rf $$dir && mkdir -p $$dir; \
	  PYTHONPATH=dv/model $(PYTHON) -m bxm_model.cases $$case --build $(BUILD) --seed $(SEED) \
	    --out $$dir > $$dir/gen.log 2>&1 || { tail -20 $$dir/gen.log; echo "FAIL gl_case $(GL_NAME) $(BUILD) $$case" \
	    | tee -a $(GL_OUT)/results.txt; status=1; continue; }; \
	  /usr/bin/time -v -o $$dir/sim.time $(GL_OUT)/tb/sim +case=$$dir +seed=$(SEED) \
	    +verilator+seed+$(SEED) +verilator+rand+reset+2 > $$dir/sim.log 2>&1; rc=$$?; \
	  tail -3 $$dir/sim.log; $(call GL_TIME,case_$$case,$$dir/sim.time); \
	  if grep -q "TEST PASSED" $$dir/sim.log && test $$rc -eq 0; \
	  then echo "PASS gl_case $(GL_NAME) $(BUILD) $$case"; else echo "FAIL gl_case $(GL_NAME) $(BUILD) $$case"; fi \
	    | tee -a $(GL_OUT)/results.txt; \
	done; ! grep -q "^FAIL gl_case" $(GL_OUT)/results.txt && test $$status -eq 0

gl: gl-prep
	@$(MAKE) --no-print-directory gl-reset GL_PREPARED=1; reset=$$?; \
	  $(MAKE) --no-print-directory gl-case GL_PREPARED=1; case=$$?; \
	  test $$reset -eq 0 && test $$case -eq 0

gl-all:
	@status=0; for run in $(GL_RUNS); do IFS=:; set -- $$run; IFS=' '; \
	  $(MAKE) --no-print-directory gl GL_UNIT="$$(echo $$1 | tr + ' ')" BUILD=$$2 GL_LANES=$$3 \
	    GL_BLOCKS=$$(test "$$4" = blocks && echo 1) || status=1; \
	done; \
	cat $(foreach run,$(GL_RUNS),$(call GL_RUN_OUT,$(subst :, ,$(run)))/results.txt) \
	  || status=1; exit $$status

# ----------------------------------------------------------------------------
# Layout: make pnr UNIT=<unit> BUILD=small|large|reduced, or pnr-all
# ----------------------------------------------------------------------------
# One run of the flow to the final report, in build/pnr/<size>_<unit>. A lane
# leaf has no build parameter, so its size is "full" whatever BUILD says, and
# its LEF and Liberty abstract are written for units that place it as a
# macro. PNR_WRAP goes in front of the flow (a memory cap, for example), and
# syn/layout_report.py fails the run on a missing report or any violation.
PNR_CORES  ?= 5
PNR_WRAP   ?=
PNR_SIZE    = $(if $(filter $(1),$(SYN_LEAVES)),full,$(BUILD))
PNR_DIR     = $(CURDIR)/build/pnr/$(call PNR_SIZE,$(1))_$(1)
PNR_BLOCKS := $(sort $(shell sed -n 's/^LAYOUT_BLOCKS_[a-z_0-9]* *:= *//p' syn/config.mk))
PNR_GOALS   = finish $(if $(filter $(1),$(PNR_BLOCKS)),generate_abstract)
PNR_RUNS   ?= check:small $(addsuffix :small,$(SYN_LEAVES)) regs:small
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              WORK_HOME=$(call PNR_DIR,$(1)) BUILD=$(call PNR_SIZE,$(1)) UNIT=$(1) LAYOUT=1 NUM_CORES=$(PNR_CORES)
PNR_NET     = $(call PNR_DIR,$(1))/results/asap7/bxm_$(call PNR_SIZE,$(1))_$(1)/base/1_2_yosys.v

# The run folder is cleared only once the wrapper has let the run start, so
# a queued run never deletes the one before it. The netlist is edited between
# synthesis and floorplan, so the flow is called twice in one timed command.
pnr:
	@test -n "$(UNIT)" || (echo "usage: make pnr UNIT=<unit> BUILD=small|large|reduced" && exit 2)
	@echo "pnr $(call PNR_SIZE,$(UNIT)) $(UNIT) queued"
	@$(PNR_WRAP) sh -c "rm -rf $(call PNR_DIR,$(UNIT)) && mkdir -p $(call PNR_DIR,$(UNIT)) && \
	  echo pnr $(call PNR_SIZE,$(UNIT)) $(UNIT) on \$$(git rev-parse --short HEAD)\$$(git diff --quiet HEAD -- rtl syn Makefile || echo ' (modified)') \
	    > $(call PNR_DIR,$(UNIT))/run.txt && \
	  /usr/bin/time -v -o $(call PNR_DIR,$(UNIT))/time.txt sh -c \
	    '$(call PNR_FLOW,$(UNIT)) $(call PNR_NET,$(UNIT)) && \
	     $(PYTHON) syn/layout_netlist.py $(call PNR_NET,$(UNIT)) && \
	     $(call PNR_FLOW,$(UNIT)) $(call PNR_GOALS,$(UNIT))' \
	    > $(call PNR_DIR,$(UNIT))/flow.log 2>&1; echo \$$? > $(call PNR_DIR,$(UNIT))/status"
	@cat $(call PNR_DIR,$(UNIT))/run.txt
	@$(PYTHON) syn/layout_report.py $(call PNR_DIR,$(UNIT))

pnr-all:
	@status=0; for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr UNIT=$${run%%:*} BUILD=$${run##*:} || status=1; \
	done; exit $$status

# The supply-pin check of the final summary, on any database of a run from
# its power grid on (2_floorplan.odb and later), so that a parent's grid can
# be checked before it is placed.
pnr-supply:
	@test -n "$(ODB)" || (echo "usage: make pnr-supply ODB=<database>" && exit 2)
	@BXM_SUPPLY_DB=$(abspath $(ODB)) $(PNR_WRAP) openroad -no_init -exit syn/supply_pins.tcl

# Block split of one unit: make synth-blocks UNIT=<unit> BUILD=reduced
# runs the flow's synthesis step as make pnr would, for every block the unit
# places (and the blocks they place) and then the unit with its blocks as
# black boxes, in build/syn/blocks. params.txt in each run folder keeps the
# parameters it was synthesized with. syn/block_report.py prints each one's
# own standard cells and macros and fails on a missing report or a block
# over BLOCK_CELLS.
BLOCK_CELLS ?= 40000
BLOCK_OUT    = $(CURDIR)/build/syn/blocks
BLOCK_LIST   = $(shell sed -n 's/^LAYOUT_BLOCKS_$(1) *:= *//p' syn/config.mk)
BLOCK_TREE   = $(foreach block,$(call BLOCK_LIST,$(1)),$(call BLOCK_TREE,$(block)) $(block))
BLOCK_NET    = $(BLOCK_OUT)/$(BUILD)_$(1)/results/asap7/bxm_$(BUILD)_$(1)/base/1_2_yosys.v

synth-blocks:
	@test -n "$(UNIT)" || (echo "usage: make synth-blocks UNIT=<unit> BUILD=reduced" && exit 2)
	@mkdir -p $(BLOCK_OUT)
	@names="$(filter-out $(SYN_LEAVES),$(call BLOCK_TREE,$(UNIT))) $(UNIT)"; for unit in $$names; do \
	  size=$(BUILD); out=$(BLOCK_OUT)/$${size}_$$unit; \
	  echo "synth-blocks $$size $$unit"; rm -rf $$out && mkdir -p $$out; \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	    WORK_HOME=$$out BUILD=$$size UNIT=$$unit LAYOUT=1 print-VERILOG_TOP_PARAMS \
	    | sed -n 's/^VERILOG_TOP_PARAMS: *//p' > $$out/params.txt; \
	  /usr/bin/time -v -o $$out/time.txt $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$$out BUILD=$$size UNIT=$$unit LAYOUT=1 \
	    NUM_CORES=$(SYN_CORES) $$out/results/asap7/bxm_$${size}_$$unit/base/1_2_yosys.v > $$out/flow.log 2>&1 || \
	    { echo "FAIL synth-blocks $$size $$unit, see $$out/flow.log"; tail -5 $$out/flow.log; }; \
	done; \
	$(PYTHON) syn/block_report.py $(BLOCK_CELLS) $$(for unit in $$names; do echo $(BLOCK_OUT)/$(BUILD)_$$unit; done)

print-params:
	@echo $(PARAMS)

clean:
	rm -rf build
