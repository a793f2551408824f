# Synthesis (gatesyn), layout (laypnr in OpenROAD-flow-scripts) and the four-state simulator (Poppy)

GATESYN ?= gatesyn
POPPY ?= poppy
THREADS ?= $(shell nproc)
export POPPY THREADS

.PHONY: tool-check elab synth pnr test-4state

tool-check:
	@command -v $(GATESYN) >/dev/null || { echo "$(GATESYN) is not on PATH" >&2; exit 1; }
	@echo "synthesis: $$($(GATESYN) --version)"

# Elaboration check at both sizes: refuses latches, combinational loops, undriven and multiply driven
# nets, also in logic that no output reads (--portable)
ELAB := $(GATESYN) lint --top $(TOP) --rules chip --no-latches --portable --ours syn/asap7_macros.v --empty-blackboxes

elab: check-sources tool-check
	mkdir -p $(BUILD)/elab
	$(ELAB) -f $(TOP_LIST) 2>&1 | tee $(BUILD)/elab/product.log
	$(ELAB) -G $(TEST_SIZE) -f $(TOP_LIST) 2>&1 | tee $(BUILD)/elab/test.log

# Full-size synthesis timed at the slow corner
synth: check-sources
	tools/synth.sh $(BUILD)/synth full

# Synthesis, then place and route at the size that config.mk gives
pnr: check-sources
	tools/pnr.sh $(BUILD)/pnr

# The benches on the four-state simulator, which counts no coverage
test-4state:
	$(PYTHON) tools/poppy_bench.py --jobs $(JOBS)
