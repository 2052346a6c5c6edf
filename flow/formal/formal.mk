# make formal: SymbiYosys proofs of the key control properties, and the
# witnesses that show the top-level proofs are not vacuous. Each run is one
# task of a flow/formal/<unit>.sby file, named <unit> or <unit>-<task>. A proof
# passes with PASS. A witness is a bounded search for a case written as the
# assertion that it never happens, so it passes only when that assertion fails
# (REACHED). Any other result (a failed or undecided proof, an unreached
# witness, an error, a time-out, a run that left no result) fails the target.
FORMAL_OUT = $(BUILD)/formal
FORMAL_PROOFS := fifo-control fifo-order axi_master prefetch-bl8 prefetch-bl16 sequencer-default sequencer-aw24 \
  capture-bl8 capture-bl4 capture-status8 capture-status2 desc_fetch-default desc_fetch-aw20 \
  vsum-default vsum-w16 predistort-bank interlock-latch lsq-default lsq-l3 detune_est-swap detune_est-record \
  top-drive top-set top-count top-drive500 top-set500 top-count500 live-div128 live-div500
FORMAL_WITNESSES := top-witness_drive top-witness_abort top-witness_load top-witness_done live-witness
FORMAL_RUNS := $(FORMAL_PROOFS) $(FORMAL_WITNESSES)
# One proof per core, at most four (each engine runs on one core).
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
FORMAL_TIMEOUT ?= 600
FORMAL_RESULTS = $(addprefix $(FORMAL_OUT)/,$(addsuffix .result,$(FORMAL_RUNS)))

.PHONY: formal formal-force
formal:
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_RESULTS) || true
	@proved=0; proofs=0; reached=0; witnesses=0; props=0; \
	for run in $(FORMAL_RUNS); do \
	  case " $(FORMAL_WITNESSES) " in *" $$run "*) kind=witness; want=REACHED;; *) kind=proof; want=PASS;; esac; \
	  read -r status seconds engine count < $(FORMAL_OUT)/$$run.result 2>/dev/null || status=ERROR; \
	  if [ $$kind = witness ]; then \
	    witnesses=$$((witnesses + 1)); [ "$$status" = "$$want" ] && reached=$$((reached + 1)); \
	    label=reached; \
	  else \
	    proofs=$$((proofs + 1)); \
	    [ "$$status" = "$$want" ] && { proved=$$((proved + 1)); props=$$((props + count)); }; \
	    label=properties; \
	  fi; \
	  printf 'formal %-18s %-9s %4ss  %-15s %3s %s\n' "$$run" "$$status" "$${seconds:-?}" \
	    "$${engine:-?}" "$${count:-?}" "$$label"; \
	done; \
	passed=$$((proved + reached)); total=$$((proofs + witnesses)); \
	echo "MEASURED formal_proved=$$proved/$$proofs"; \
	echo "MEASURED formal_witnesses_reached=$$reached/$$witnesses"; \
	echo "MEASURED formal_passed=$$passed/$$total"; \
	echo "MEASURED formal_properties_proved=$$props"; \
	if [ $$passed -eq $$total ]; then \
	  echo "RESULT formal PASS: $$passed/$$total ($$proved/$$proofs proofs, $$reached/$$witnesses witnesses reached)"; \
	else \
	  echo "RESULT formal FAIL: $$passed/$$total ($$proved/$$proofs proofs, $$reached/$$witnesses witnesses reached; logs in $(FORMAL_OUT))"; \
	  exit 1; \
	fi

# One run: sby runs in flow/formal, as the [files] paths are relative to where
# it runs; then record status, seconds, engine and a count from the status
# database: the properties proved, or for a witness the witness assertions
# that failed. A witness counts as REACHED only if sby ended on the failure it
# expects and the assertion itself is listed as failed; one that held to the
# search depth is UNREACHED. A run stopped by the time limit is TIMEOUT.
$(FORMAL_OUT)/%.result: formal-force
	@mkdir -p $(FORMAL_OUT)
	@name=$*; unit=$${name%%-*}; task=; [ "$$unit" = "$$name" ] || task=$${name#*-}; \
	witness=$(if $(filter $*,$(FORMAL_WITNESSES)),1,0); \
	start=$$(date +%s); \
	( cd flow/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_OUT))/$$name \
	  $$unit.sby $$task ) > $(FORMAL_OUT)/$$name.log 2>&1; rc=$$?; \
	status=$$(awk 'NR == 1 {print $$1}' $(FORMAL_OUT)/$$name/status 2>/dev/null); \
	[ $$rc -eq 124 ] && status=TIMEOUT; \
	engine=$$(awk '/^\[engines\]/ {getline; print $$1 "-" $$2; exit}' $(FORMAL_OUT)/$$name/config.sby \
	  2>/dev/null); \
	sby --status $(FORMAL_OUT)/$$name > $(FORMAL_OUT)/$$name.properties 2>/dev/null; \
	if [ $$witness = 1 ]; then \
	  count=$$(grep -c 'w_case_never_happens  *FAIL$$' $(FORMAL_OUT)/$$name.properties 2>/dev/null); \
	  case "$$status" in \
	    FAIL) if [ $$rc -eq 0 ] && [ "$${count:-0}" -ge 1 ]; then status=REACHED; else status=ERROR; fi;; \
	    PASS) status=UNREACHED;; \
	  esac; \
	else \
	  count=$$(grep -c ' PASS$$' $(FORMAL_OUT)/$$name.properties 2>/dev/null); \
	fi; \
	echo "$${status:-ERROR} $$(( $$(date +%s) - start )) $${engine:-none} $${count:-0}" > $@

formal-force:
