# Isotherm LLC build

include tools/tools.mk

BUILD ?= build
INC := rtl/include
TOP_LIST := rtl/isl_llc.f
SLICE_LIST := rtl/isl_slice.f

# Build sizes: full, layout (one slice alone) and proof
FULL_PARAMS :=
LAYOUT_PARAMS := P_SLICES=1 P_SETS=256
PROOF_PARAMS := P_CORES=2 P_SLICES=1 P_SETS=4 P_WAYS=4 P_MSHRS=4 P_WBS=2 \
	P_WATS=2 P_SNPS=2 P_WAITS=2 P_GRANTS=4 P_PA=16 P_OFFERS=2 P_PF_STREAMS=1 P_PF_QUEUE=2 \
	P_PF_MSHRS=2

VERILATOR_LINT := verilator --lint-only -Wall -I$(INC)
SLANG_LINT := slang --quiet -I $(INC) --error-limit 50

export SIM_RUN SIM_SEED SIM_TOP SIM_PARAM SIM_DEFINE SIM_INCDIR BUILD

.PHONY: all lint lint-full lint-layout lint-proof test test-uncovered regress elab elab-full \
	elab-layout elab-proof model mutants synth pnr gls clean

all: lint test elab

# Lint each shipped build with both linters
lint: lint-full lint-layout lint-proof

lint-full:
	@echo "lint: full size"
	$(VERILATOR_LINT) -f $(TOP_LIST) --top-module isl_llc
	$(SLANG_LINT) -f $(TOP_LIST) --top isl_llc

lint-layout:
	@echo "lint: layout size (slice alone)"
	$(VERILATOR_LINT) -f $(SLICE_LIST) --top-module isl_slice $(foreach p,$(LAYOUT_PARAMS),-G$(p))
	$(SLANG_LINT) -f $(SLICE_LIST) --top isl_slice $(foreach p,$(LAYOUT_PARAMS),-G $(p))

lint-proof:
	@echo "lint: proof size"
	$(VERILATOR_LINT) -f $(TOP_LIST) --top-module isl_llc $(addprefix -G,$(PROOF_PARAMS))
	$(SLANG_LINT) -f $(TOP_LIST) --top isl_llc $(foreach p,$(PROOF_PARAMS),-G $(p))

# Self-checking simulation tests (TESTS="NAME .." runs only those)
TEST_LISTS := dv/tests.txt,dv/tb/isl_llc_tests.txt,dv/tb/selftest/selftests.txt

test:
	@python3 scripts/run_tests.py $(TEST_LISTS) $(TESTS)

# Only the tests that make coverage does not simulate, which CI runs beside it
test-uncovered:
	@python3 scripts/run_tests.py --uncovered $(TEST_LISTS) $(TESTS)

# Every random top-level test on many seeds, outside CI
REGRESS_TESTS := top_random top_random_small top_random_hot top_win_random top_err_ecc_random \
	top_err_uncorr_random top_reconf_stress
REGRESS_SEEDS ?= 20

regress:
	@python3 scripts/run_tests.py --seeds $(REGRESS_SEEDS) dv/tb/isl_llc_tests.txt $(REGRESS_TESTS)

# Synthesis reads each build and refuses latches, loops, undriven and multiply driven nets
elab: elab-full elab-layout elab-proof

elab-full:
	@echo "elab: full size"
	@$(ELAB_RUN) $(ELAB_TOP) isl_llc $(ELAB_INCDIR) $(INC) -f $(TOP_LIST)

elab-layout:
	@echo "elab: layout size (slice alone)"
	@$(ELAB_RUN) $(ELAB_TOP) isl_slice $(ELAB_INCDIR) $(INC) \
		$(addprefix $(ELAB_PARAM),$(LAYOUT_PARAMS)) -f $(SLICE_LIST)

elab-proof:
	@echo "elab: proof size"
	@$(ELAB_RUN) $(ELAB_TOP) isl_llc $(ELAB_INCDIR) $(INC) \
		$(addprefix $(ELAB_PARAM),$(PROOF_PARAMS)) -f $(TOP_LIST)

# Protocol models, outside CI
model:
	@command -v rumur >/dev/null || (apt-get update -qq && apt-get install -y -qq rumur)
	@sh dv/model/run_models.sh $(BUILD)/model

# Planted test bugs, applied one at a time to a copy of the RTL (MUTANTS="ID .." runs only those)
mutants:
	@python3 scripts/mutants.py run $(MUTANTS)

# Synthesis and layout settings: slow corner cells and the macros of the RAM wrappers
include tools/synth.mk

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
RAM_MACROS := $(basename $(notdir $(shell cat rtl/common/macro_models/macro_models.f)))
SYN_CELL_LIBS := $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS := $(RAM_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
SYN_SETTINGS = SYN_LIBS="$(SYN_CELL_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	SYN_LEFS="$(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
		$(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(RAM_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)" \
	SYN_RC=$(PLATFORM_DIR)/setRC.tcl SYN_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" \
	SYN_SDC=syn/isl_llc.sdc SYN_THREADS=$(shell nproc)
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_RESULTS = $(PNR_DIR)/results/asap7/isl_slice/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/isl_slice/base

# Full-size synthesis at the slow corner
synth:
	@echo "synth: full size isl_llc"
	@$(SYN_SETTINGS) SYN_TOP=isl_llc SYN_LISTS="rtl/common/macros.f $(TOP_LIST)" \
		SYN_PARAMS="$(FULL_PARAMS)" SYN_OUT=$(BUILD)/synth $(SYNTH_SCRIPT)

# One slice at the layout size through the OpenROAD flow, both corners, equivalence, then the
# sign-off verdict
pnr:
	@echo "pnr: synthesis of isl_slice at layout size"
	@$(SYN_SETTINGS) SYN_TOP=isl_slice SYN_LISTS="rtl/common/macros.f $(SLICE_LIST)" \
		SYN_PARAMS="$(LAYOUT_PARAMS)" SYN_OUT=$(PNR_DIR)/synth $(SYNTH_SCRIPT)
	@echo "pnr: layout"
	@rm -f $(PNR_REPORTS)/signoff.txt
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		SYNTH_NETLIST_FILES=$(PNR_DIR)/synth/isl_slice.v NUM_CORES=$(shell nproc) $(LAYOUT_FLOW_VARS)
	@echo "pnr: equivalence of the routed netlist"
	@$(EQUIV_SCRIPT) isl_slice $(PNR_RESULTS)/6_final.v $(PNR_DIR)/synth/stages $(PNR_DIR)/equiv \
		"rtl/common/macros.f $(SLICE_LIST)" "$(LAYOUT_PARAMS)" "$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)"
	@if tail -n 1 $(PNR_REPORTS)/signoff.txt | grep -qx "sign-off met" && \
		! grep -q "^FAIL" $(PNR_REPORTS)/signoff.txt; then \
		echo "pnr: sign-off met at both corners, routed netlist proved equal to its RTL"; \
	else \
		echo "pnr: FAIL, sign-off not met or not made ($(PNR_REPORTS)/signoff.txt)"; exit 1; \
	fi

# Testbenches on the netlists of make pnr (slice) and make synth (whole block), from unknown state
gls:
	@GLS_PARAMS="$(LAYOUT_PARAMS)" python3 scripts/gls.py slice $(PNR_DIR)/synth/isl_slice.v \
		$(PLATFORM_DIR)/verilog/stdcell $(abspath $(BUILD))/gls/slice
	@GLS_PARAMS="$(FULL_PARAMS)" python3 scripts/gls.py top $(abspath $(BUILD))/synth/isl_llc.v \
		$(PLATFORM_DIR)/verilog/stdcell $(abspath $(BUILD))/gls/top

# Formal proofs at the proof size. Each run builds its model once (the reset walk and the
# preload are simulated there, for the run's own count of cycles), then runs a cover task,
# which fails on any cover not reached within its depth, and a bounded check of its properties.
FORMAL_RUNS := isl_llc_p124 isl_llc_p356 isl_llc_p356_close isl_llc_p356_recall \
	isl_llc_p356_sweep
FORMAL_SOURCES := -I rtl/include -I rtl/common -I rtl/slice -f rtl/isl_llc.f
FORMAL_P356 := -D CHECK_P3 -D CHECK_P5 -D CHECK_P6 -D PF_FREE dv/formal/isl_tag_pipe_formal.sv
# Run p124 starts with core 0 pulling an offered line and an offer on its way to core 1
FORMAL_OFFERS := -D PRELOAD_OFFER -D PRELOAD_OFFER0_AT=507 -D PRELOAD_OFFER1_AT=512 -D COVER_OFFERS
FORMAL_DEFS_isl_llc_p124 := -D CHECK_P1 -D CHECK_P2 -D CHECK_P4 -D COVER_SNOOPS -D NO_APB -D PF_FREE \
	-D COVER_PF_PIPE $(FORMAL_OFFERS) dv/formal/isl_tag_pipe_formal.sv dv/formal/isl_mshr_formal.sv
FORMAL_DEFS_isl_llc_p356 := $(FORMAL_P356) -D COVER_COMMIT -D COVER_RO -D COVER_CLOSED -D COVER_PF_PIPE
FORMAL_DEFS_isl_llc_p356_close := $(FORMAL_P356) -D START_CLOSE -D COVER_USE_ONCE -D COVER_CLOSED \
	-D COVER_PF_QUEUE
FORMAL_DEFS_isl_llc_p356_recall := $(FORMAL_P356) -D START_RECALL -D COVER_RECALL_WB -D COVER_RO \
	-D COVER_OPEN -D COVER_PF_QUEUE
FORMAL_DEFS_isl_llc_p356_sweep := $(FORMAL_P356) -D START_SWEEP -D COVER_RO -D COVER_REFUSED \
	-D COVER_OPEN -D COVER_PF_QUEUE

# Every run searches with the crossbar's held vector cut from the regulators and left free, so
# properties 1 to 6 hold under every pattern of holds. The cut follows the simulated start,
# which holds nothing.
FORMAL_HOLD_NET := w:u_llc.u_xbar.bw_hold
FORMAL_HOLD_CUT := select -assert-count 1 $(FORMAL_HOLD_NET); cutpoint $(FORMAL_HOLD_NET);
# Every run also cuts the slice's prefetch input from the prefetcher, so its properties hold
# under every pattern of prefetches that the queue's handshake allows (PF_FREE in the harness).
FORMAL_PF_NETS := w:u_llc.pf_pq_valid w:u_llc.pf_pq_addr w:u_llc.pf_pq_part
FORMAL_PF_CUT := select -assert-count 3 $(FORMAL_PF_NETS); cutpoint $(FORMAL_PF_NETS);
FORMAL_FREE_CUT := $(FORMAL_HOLD_CUT) $(FORMAL_PF_CUT)
FORMAL_CUT_isl_llc_p124 := $(FORMAL_FREE_CUT)
FORMAL_CUT_isl_llc_p356 := $(FORMAL_FREE_CUT)
FORMAL_CUT_isl_llc_p356_close := $(FORMAL_FREE_CUT)
FORMAL_CUT_isl_llc_p356_recall := $(FORMAL_FREE_CUT)
FORMAL_CUT_isl_llc_p356_sweep := $(FORMAL_FREE_CUT)

# Cycles simulated before each search: reset, tag walk and preload, up to the staged COMMIT
# or to a point inside the window transitions that follow it (see make formal-walk)
FORMAL_WARM_CYCLES := 526
FORMAL_START_isl_llc_p356_close := 564
FORMAL_START_isl_llc_p356_recall := 596
FORMAL_START_isl_llc_p356_sweep := 608
formal_start = $(or $(FORMAL_START_$(1)),$(FORMAL_WARM_CYCLES))

FORMAL_CI_RUNS := $(FORMAL_RUNS)

.PHONY: formal formal-ci formal-walk $(addprefix formal-,$(FORMAL_RUNS))

formal: $(addprefix formal-,$(FORMAL_RUNS))

# Run two jobs at a time and count each as passed or failed
formal-ci:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j 2 $(addprefix formal-,$(FORMAL_CI_RUNS)) 2>&1 | \
		tee $(BUILD)/formal/ci.log
	@passed=$$(grep -cE "^formal: [a-z0-9_]+ PASS" $(BUILD)/formal/ci.log); \
	failed=$$(($(words $(FORMAL_CI_RUNS)) - passed)); \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@rm -rf $(BUILD)/formal/$* && mkdir -p $(BUILD)/formal/$*
	@echo "formal: $* model, search from cycle $(call formal_start,$*)"
	@yosys -q -l $(BUILD)/formal/$*/model.log -p "read_slang $(FORMAL_DEFS_$*) \
		-D SIM_CYCLES=$(call formal_start,$*) $(FORMAL_SOURCES) \
		dv/formal/isl_llc_formal.sv --top isl_llc_formal; prep -top isl_llc_formal; flatten; \
		memory_map; opt -fast; async2sync; chformal -lower; \
		sim -clock clk -n $(call formal_start,$*) -zinit -w; $(FORMAL_CUT_$*) setundef -anyseq; \
		write_rtlil $(BUILD)/formal/$*/model.il" \
		> /dev/null 2>&1 || (echo "formal: $* FAIL (model does not build)"; exit 1)
	@cp dv/formal/$*.sby $(BUILD)/formal/$*/
	@echo "formal: $* cover and bounded check started"
	@cd $(BUILD)/formal/$* && sby -f $*.sby > sby.log 2>&1; \
	covers=$$(grep -c "Reached cover statement" $*_cover/logfile.txt 2>/dev/null); \
	grep -E "summary: (engine|Elapsed process)|DONE" sby.log | sed -E "s/^SBY +[0-9:]+ /formal: /"; \
	if [ -f $*_cover/PASS ] && [ -f $*_bmc/PASS ] && [ "$${covers:-0}" -gt 0 ]; then \
		echo "formal: $* PASS ($$covers covers reached)"; \
	else \
		grep -E "Unreached cover|Assert failed|failed assertion" sby.log | head -20; \
		echo "formal: $* FAIL"; exit 1; \
	fi

# Simulate the preload on through the COMMIT and both window transitions, and report the
# cycle of each step and the state each run starts from
formal-walk:
	@mkdir -p $(BUILD)/formal/walk
	@python3 scripts/formal_walk.py --build $(BUILD)/formal/walk --sources "$(FORMAL_SOURCES)" \
		$(foreach run,$(filter isl_llc_p356%,$(FORMAL_RUNS)),$(run)=$(call formal_start,$(run)))

# Unbounded proofs on the units that own each property's state
FORMAL_UNIT_RUNS := isl_alloc_unit isl_cfg_unit isl_mshr_unit isl_tag_alloc_unit isl_tag_excl_unit \
	isl_tag_ro_unit isl_win_ctl_unit isl_bw_reg_unit isl_xbar_hold_unit isl_pf_unit

.PHONY: formal-unit $(addprefix formal-unit-,$(FORMAL_UNIT_RUNS))

formal: formal-unit

# Run two proofs side by side, because the prefetcher's proof alone takes minutes
formal-unit:
	@$(MAKE) --no-print-directory -k -j 2 $(addprefix formal-unit-,$(FORMAL_UNIT_RUNS))

$(addprefix formal-unit-,$(FORMAL_UNIT_RUNS)): formal-unit-%:
	@mkdir -p $(BUILD)/formal-unit
	@echo "formal-unit: $* started"
	@if sby -f --prefix $(BUILD)/formal-unit/$* dv/formal/unit/$*.sby > $(BUILD)/formal-unit/$*.log 2>&1 && \
		grep -q "DONE (PASS" $(BUILD)/formal-unit/$*.log && \
		! grep "DONE (" $(BUILD)/formal-unit/$*.log | grep -qv "DONE (PASS"; then \
		echo "formal-unit: $* PASS"; \
	else \
		echo "formal-unit: $* FAIL"; grep -E "summary|DONE" $(BUILD)/formal-unit/$*.log; exit 1; \
	fi

# Line and branch coverage of the RTL under Verilator, one build per parameter set
.PHONY: coverage

coverage:
	@python3 scripts/coverage.py

clean:
	rm -rf $(BUILD)
