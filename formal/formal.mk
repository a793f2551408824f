# Formal proofs with SymbiYosys, included from the top-level Makefile

SBY ?= sby
FORMAL_TOOLS := $(SBY) yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla
FORMAL_BUILD := build/formal

# proof.task runs that must pass, and those that fail today and are listed in formal/README.rst
FORMAL_RUNS := async_fifo.prove async_fifo.cover \
	integ_events.prove integ_events.cover \
	host_dma.prove host_dma.cover \
	corr_dump.prove corr_dump.cover \
	acq_queue.prove acq_queue.bounded acq_queue.cover \
	corr_entries.entries corr_entries.configs corr_entries.cover
FORMAL_KNOWN :=

FORMAL_TARGETS := $(addprefix formal-run-,$(FORMAL_RUNS) $(FORMAL_KNOWN))

# Benches that bind the proofs' checkers into their units. The four-state simulator leaves out the
# lane entry tests, whose product-size correlator it did not finish in 15 minutes (a known issue).
FORMAL_BENCHES := formal_async_fifo,formal_integ_events,formal_host_dma,formal_corr_dump,formal_acqq,formal_corr_entries
FORMAL_4STATE_BENCHES := formal_async_fifo,formal_integ_events,formal_host_dma,formal_corr_dump,formal_acqq

# Two acquisition bench tests on the four-state simulator too. Their clock runs before the reset, so
# a check that meets unknown state before a reset fails here, and not only in a bench of its own.
FORMAL_4STATE_QUEUE_TESTS := acqq_reset,acqq_request_after_restart

.PHONY: formal formal-tools formal-proofs formal-sim formal-sim-2state formal-sim-4state $(FORMAL_TARGETS)

formal-tools:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "formal: $$tool is not on PATH" >&2; exit 1; }; \
	done

# The .sby files name their sources relative to build/formal, so every run starts there.
# Each run leaves sby's status word and its wall-clock seconds in <proof>_<task>.result.
$(FORMAL_TARGETS): formal-run-%: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@proof=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); run=$${proof}_$${task}; \
	cd $(FORMAL_BUILD) && rm -f $$run.result && started=$$(date +%s); \
	$(SBY) -f -d $$run ../../formal/$$proof/$$proof.sby $$task > $$run.log 2>&1 || true; \
	status=$$( (head -n 1 $$run/status 2>/dev/null || true) | cut -d ' ' -f 1); \
	echo "$${status:-ERROR} $$(( $$(date +%s) - started ))" > $$run.result; \
	echo "formal: $$proof $$task $${status:-ERROR} (see $(FORMAL_BUILD)/$$run.log)"

formal: formal-proofs formal-sim

formal-sim: formal-sim-2state formal-sim-4state

formal-sim-2state:
	$(MAKE) --no-print-directory test BENCH=$(FORMAL_BENCHES)

formal-sim-4state:
	$(MAKE) --no-print-directory test-4state BENCH=$(FORMAL_4STATE_BENCHES) TESTCASE=
	$(MAKE) --no-print-directory test-4state BENCH=acqq TESTCASE=$(FORMAL_4STATE_QUEUE_TESTS)

formal-proofs: $(FORMAL_TARGETS)
	@cd $(FORMAL_BUILD) && failed=0; \
	printf '%-14s %-11s %-7s %s\n' proof task result seconds; \
	for run in $(FORMAL_RUNS) $(FORMAL_KNOWN); do \
	  proof=$${run%%.*}; task=$${run#*.}; \
	  read -r status seconds < $${proof}_$${task}.result 2>/dev/null || status=ERROR; \
	  verdict=$$status; \
	  case " $(FORMAL_KNOWN) " in \
	    *" $$run "*) \
	      case $$status in \
	        FAIL) verdict="FAIL (known issue)";; \
	        PASS) verdict="PASS (known issue no longer seen)";; \
	        *) failed=1;; \
	      esac;; \
	    *) [ "$$status" = PASS ] || failed=1;; \
	  esac; \
	  printf '%-14s %-11s %-7s %s\n' $$proof $$task "$$verdict" "$${seconds:-?}"; \
	done; \
	exit $$failed
