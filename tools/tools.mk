# Synthesis (gatesyn), layout (laypnr in OpenROAD-flow-scripts) and the four-state simulator (Poppy)

GATESYN ?= gatesyn
POPPY ?= poppy
THREADS ?= $(shell nproc)
export POPPY THREADS

.PHONY: tool-check elab synth pnr layout equiv gate test-4state port-audit

# Units laid out alone, smallest first. bk_corr is laid out as one of its four lanes and, last, whole
# at the test size; bk_acq at the segment size that syn/config.mk gives. make pnr fails unless the
# list holds every unit of bk_top.
PNR_UNITS ?= bk_glue bk_fe bk_host_dma bk_host_regs bk_snap bk_meas bk_acqq bk_loop bk_lock bk_integ bk_code \
  bk_corr_lane bk_acq bk_corr

tool-check:
	@command -v $(GATESYN) >/dev/null || { echo "$(GATESYN) is not on PATH" >&2; exit 1; }
	@echo "synthesis: $$($(GATESYN) --version)"

# Elaboration check at both sizes: refuses latches, combinational loops, undriven and multiply driven
# nets, also in logic that no output reads (--portable)
ELAB := $(GATESYN) lint --top $(TOP) --rules chip --no-latches --portable --ours syn/asap7_macros.v --empty-blackboxes

# A read that can pass the end of an array (SV-276) fails the target unless tools/elab_waivers.txt
# names its file and array with a reason. A waiver that matches no warning fails it too.
ELAB_WAIVERS := tools/elab_waivers.txt

elab: check-sources tool-check
	mkdir -p $(BUILD)/elab
	$(ELAB) -f $(TOP_LIST) 2>&1 | tee $(BUILD)/elab/product.log
	$(ELAB) -G $(TEST_SIZE) -f $(TOP_LIST) 2>&1 | tee $(BUILD)/elab/test.log
	$(PYTHON) tools/elab_check.py $(ELAB_WAIVERS) $(BUILD)/elab/product.log $(BUILD)/elab/test.log

# Full-size synthesis timed at the slow corner, with a report per unit
synth: check-sources
	tools/synth.sh $(BUILD)/synth bk_top product

# Release check: every unit of bk_top among PNR_UNITS, the layout and layout checks of each, each
# routed netlist against its RTL, then the gate-level runs. It fails if any part fails, after all ran.
pnr: check-sources
	tools/release.sh $(BUILD) $(PNR_UNITS)

# Synthesis, then place and route and the layout checks of each unit of PNR_UNITS, for partial runs
layout: check-sources
	tools/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

# Each unit of PNR_UNITS synthesized alone, with its port paths that miss the port budgets
port-audit: check-sources
	tools/port_audit.sh $(BUILD)/audit $(PNR_UNITS)

# Each routed netlist of make pnr or make layout proved equal to its RTL
equiv:
	tools/equiv.sh $(BUILD)/pnr $(PNR_UNITS)

# The test-size netlist of bk_top: reset from unknown state and the top-level pair test
gate: check-sources
	tools/gate.sh $(BUILD)/gate

# The benches on the four-state simulator, which counts no coverage
test-4state:
	$(PYTHON) tools/poppy_bench.py --jobs $(JOBS)
