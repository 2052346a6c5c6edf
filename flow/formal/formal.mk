# make formal: SymbiYosys proofs of the key control properties. Each proof is
# one task of a flow/formal/<unit>.sby file, named <unit> or <unit>-<task>;
# any result but PASS (a failed, undecided or unrun proof) fails the target.
FORMAL_OUT = $(BUILD)/formal
FORMAL_PROOFS := fifo-control fifo-order axi_master prefetch-bl8 prefetch-bl16 sequencer-default sequencer-aw24 \
  capture-bl8 capture-bl4 capture-status8 capture-status2 desc_fetch-default desc_fetch-aw20 \
  vsum-default vsum-w16 predistort-bank interlock-latch lsq-default lsq-l3 detune_est-swap detune_est-record \
  top-drive top-set top-count top-drive500 top-set500 top-count500
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 600
FORMAL_RESULTS = $(addprefix $(FORMAL_OUT)/,$(addsuffix .result,$(FORMAL_PROOFS)))

.PHONY: formal formal-force
formal:
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_RESULTS) || true
	@proved=0; total=0; props=0; \
	for proof in $(FORMAL_PROOFS); do \
	  total=$$((total + 1)); \
	  read -r status seconds engine count < $(FORMAL_OUT)/$$proof.result 2>/dev/null || status=ERROR; \
	  [ "$$status" = PASS ] && { proved=$$((proved + 1)); props=$$((props + count)); }; \
	  printf 'formal %-18s %-7s %4ss  %-15s %3s properties\n' "$$proof" "$$status" "$${seconds:-?}" \
	    "$${engine:-?}" "$${count:-?}"; \
	done; \
	echo "MEASURED formal_proved=$$proved/$$total"; \
	echo "MEASURED formal_properties_proved=$$props"; \
	if [ $$proved -eq $$total ]; then echo "RESULT formal PASS: $$proved/$$total proofs"; \
	else echo "RESULT formal FAIL: $$proved/$$total proofs (logs in $(FORMAL_OUT))"; exit 1; fi

# One proof: sby runs in flow/formal, as the [files] paths are relative to
# where it runs; then record status, seconds, engine and the number of
# properties the status database lists as proved.
$(FORMAL_OUT)/%.result: formal-force
	@mkdir -p $(FORMAL_OUT)
	@name=$*; unit=$${name%%-*}; task=; [ "$$unit" = "$$name" ] || task=$${name#*-}; \
	start=$$(date +%s); \
	( cd flow/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_OUT))/$$name \
	  $$unit.sby $$task ) > $(FORMAL_OUT)/$$name.log 2>&1; \
	status=$$(awk 'NR == 1 {print $$1}' $(FORMAL_OUT)/$$name/status 2>/dev/null); \
	engine=$$(awk '/^\[engines\]/ {getline; print $$1 "-" $$2; exit}' $(FORMAL_OUT)/$$name/config.sby \
	  2>/dev/null); \
	sby --status $(FORMAL_OUT)/$$name > $(FORMAL_OUT)/$$name.properties 2>/dev/null; \
	count=$$(grep -c ' PASS$$' $(FORMAL_OUT)/$$name.properties 2>/dev/null); \
	echo "$${status:-ERROR} $$(( $$(date +%s) - start )) $${engine:-none} $${count:-0}" > $@

formal-force:
