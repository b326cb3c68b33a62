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
	P_WATS=2 P_SNPS=2 P_WAITS=2 P_GRANTS=4 P_PA=16

VERILATOR_LINT := verilator --lint-only -Wall -I$(INC)
SLANG_LINT := slang --quiet -I $(INC) --error-limit 50

export SIM_RUN SIM_SEED SIM_TOP SIM_PARAM SIM_DEFINE SIM_INCDIR BUILD

.PHONY: all lint lint-full lint-layout lint-proof test elab elab-full \
	elab-layout elab-proof model mutants clean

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

# Self-checking simulation tests
test:
	@python3 scripts/run_tests.py dv/tests.txt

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
	@sh dv/model/run_models.sh $(BUILD)/model

# Planted test bugs, applied one at a time to a copy of the RTL
mutants:
	@python3 scripts/mutants.py run

clean:
	rm -rf $(BUILD)
