# make synth-<top>: the stock OpenROAD flow on ASAP7 through clock-tree synthesis (synthesis,
# placement, the clock tree and its hold repair, then timing at 2,000 ps with the top's
# constraints on placement-estimated wires) for a companion top with flow/<top>/config.mk, in
# a folder outside the repository. Before the clock tree no hold repair has run and the reset
# is unbuffered, so port hold with real -min delays is judged only from this step on. Prints
# cells, area and worst slack from the flow's metrics; a negative setup or hold slack, or a
# missing metric, fails the target.
SYNTH_DIR ?= /tmp/kudu-synth
SYNTH_CORES ?= 2
SYNTH_STEP ?= cts
SYNTH_TOPS := $(patsubst flow/%/config.mk,%,$(wildcard flow/kudu_*/config.mk))

.PHONY: $(addprefix synth-,$(SYNTH_TOPS))

define synth_rule
synth-$(1): pnr-tools
	@case "$(abspath $(SYNTH_DIR))/" in "$(CURDIR)/"*|/) echo "synth: SYNTH_DIR must be outside the repository"; exit 1;; esac
	rm -rf $(SYNTH_DIR)/$(1)
	mkdir -p $(SYNTH_DIR)/$(1)/src
	cp -r rtl flow $(SYNTH_DIR)/$(1)/src/
	env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SYNTH_DIR)/$(1)/src/flow/$(1)/config.mk KUDU_ROOT=$(SYNTH_DIR)/$(1)/src \
	  WORK_HOME=$(SYNTH_DIR)/$(1)/work NUM_CORES=$(SYNTH_CORES) $(SYNTH_STEP) \
	  > $(SYNTH_DIR)/$(1)/flow.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/$(1)/flow.log; \
	  echo "RESULT synth-$(1) FAIL: the flow stopped before its metrics"; exit 1; }
	@python3 -c 'import json, sys; \
	  m = json.load(open(sys.argv[1])); \
	  keys = ["cts__design__instance__count__stdcell", "cts__design__instance__area", \
	          "cts__timing__setup__ws", "cts__timing__hold__ws"]; \
	  missing = [k for k in keys if k not in m]; \
	  missing and sys.exit("synth: metrics missing: " + ", ".join(missing)); \
	  setup, hold = m[keys[2]], m[keys[3]]; \
	  print("MEASURED $(1)_cells=%d" % m[keys[0]]); \
	  print("MEASURED $(1)_area_um2=%.1f" % m[keys[1]]); \
	  print("MEASURED $(1)_setup_ws_ps=%.1f" % setup); \
	  print("MEASURED $(1)_hold_ws_ps=%.1f" % hold); \
	  ok = setup >= 0 and hold >= 0; \
	  print("RESULT synth-$(1) %s: timing after clock-tree synthesis at 2000 ps" % ("PASS" if ok else "FAIL")); \
	  sys.exit(0 if ok else 1)' \
	  $(SYNTH_DIR)/$(1)/work/logs/asap7/$(1)/base/4_1_cts.json
endef
$(foreach top,$(SYNTH_TOPS),$(eval $(call synth_rule,$(top))))
