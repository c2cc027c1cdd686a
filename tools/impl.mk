# SYNTHESIS, LAYOUT AND EQUIVALENCE
IMPL_DIR     := $(CURDIR)/build/impl
IMPL_THREADS ?= $(shell nproc)
IMPL_SDC     := $(CURDIR)/syn/kv_engine.sdc
IMPL_TOP     := kv_engine

# Standard cells at the slow corner (SS, 0.63 V, 100 C), regular threshold as in the layout.
ASAP7_LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
IMPL_COMMA      := ,
ASAP7_LIB_LIST  := $(subst ' ','$(IMPL_COMMA) ',$(foreach lib,$(ASAP7_SLOW_LIBS),'$(lib)'))

# gatesyn with the project's script: $(1) file list, $(2) result folder, $(3) more words.
# The run record makes the exit status tell whether the run came to its end.
GATESYN_RUN = gatesyn --run-record $(2)/run.json $(CURDIR)/tools/synth.tcl \
  -files $(1) -sdc $(IMPL_SDC) -out $(2) -top $(IMPL_TOP) -threads $(IMPL_THREADS) \
  $(foreach lib,$(ASAP7_SLOW_LIBS),-lib $(lib)) \
  $(foreach cell,$(ASAP7_DONT_USE),-dont_use '$(cell)') $(3)

# Path groups of the summary: register to register, from inputs, to outputs
GATESYN_GROUPS := reg in out

# Checks of a synthesis result folder $(1): every figure, the slack of each
# path group, ten paths, the watched paths and the notes of the log.
define GATESYN_CHECK
	@for key in cells registers area_um2 wns_ps tns_ps run_time_s; do \
	  grep -q "^$$key " $(1)/summary.txt || { echo "synthesis: no $$key in $(1)/summary.txt"; exit 1; }; \
	done
	@for group in $(GATESYN_GROUPS); do \
	  grep -q "^wns_$${group}_ps -\?[0-9]" $(1)/summary.txt || { echo "synthesis: no timed $$group path in $(1)/summary.txt"; exit 1; }; \
	done
	@test "$$(grep -c '^path ' $(1)/summary.txt)" -eq 10 || { echo "synthesis: not ten paths in $(1)/summary.txt"; exit 1; }
	@for watch in select_int select_int_cross select_fp select_mem fp_wake mask_int mask_fp mask_mem cam_int cam_fp wb_operand rn1_keys; do \
	  grep -q "^watch_$$watch -\?[0-9]" $(1)/summary.txt || { echo "synthesis: no $$watch path in $(1)/summary.txt"; exit 1; }; \
	done
	@grep -q 'FLOW-040' $(1)/synth.log || { echo "synthesis: no FLOW-040 figures in $(1)/synth.log"; exit 1; }
	@if grep 'SDC-002' $(1)/synth.log; then echo "synthesis: the SDC reader skipped a line of $(IMPL_SDC)"; exit 1; fi
	@grep -h 'FLOW-040' $(1)/synth.log
	@if grep -q 'FLOW-042' $(1)/synth.log; then \
	  echo "note: FLOW-042, the clock is out of reach, so gatesyn relaxed every path to the worst one"; fi
	@cat $(1)/summary.txt
endef

# Setup slack of a result folder $(1) against the clock, with the slack of
# each path group and the groups that miss.
define GATESYN_SLACK
	@for group in $(GATESYN_GROUPS); do \
	  echo "synthesis: worst slack of $$group paths $$(awk -v key=wns_$${group}_ps '$$1 == key {print $$2}' $(1)/summary.txt) ps"; \
	done
	@awk '$$1 == "wns_ps" {wns = $$2} \
	  $$1 ~ /^wns_[a-z]+_ps$$/ && $$2 < 0 {missed = missed " " substr($$1, 5, length($$1) - 7)} \
	  END {if (wns < 0 || missed != "") { \
	    print "synthesis: setup slack " wns " ps at 2778 ps, groups that miss:" (missed == "" ? " none" : missed); exit 1}}' \
	  $(1)/summary.txt
endef

.PHONY: synth pnr-synth

# FULL-SIZE SYNTHESIS
SYNTH_DIR := $(IMPL_DIR)/synth

synth:
	rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@start=$$(date +%s); \
	$(call GATESYN_RUN,$(CURDIR)/$(RTL_LIST),$(SYNTH_DIR)) > $(SYNTH_DIR)/synth.log 2>&1; status=$$?; \
	echo "run_time_s $$(( $$(date +%s) - start ))" >> $(SYNTH_DIR)/summary.txt; \
	if [ $$status -ne 0 ]; then tail -20 $(SYNTH_DIR)/synth.log; echo "synthesis: exit $$status"; exit 1; fi
	$(call GATESYN_CHECK,$(SYNTH_DIR))
	$(call GATESYN_SLACK,$(SYNTH_DIR))

# FLAT SYNTHESIS OF THE REDUCED BUILD
# The paths between units are timed here, with the wire estimate of
# synthesis. The netlist is also the one of the gate-level runs. The layout
# is made unit by unit below.
PNR_DIR     := $(IMPL_DIR)/pnr
PNR_RTL_LIST = $(PNR_DIR)/$(RTL_PNR_LIST)

pnr-synth:
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)/synth
	cp -r rtl $(PNR_DIR)/rtl
	@start=$$(date +%s); \
	$(call GATESYN_RUN,$(PNR_RTL_LIST),$(PNR_DIR)/synth) > $(PNR_DIR)/synth/synth.log 2>&1; status=$$?; \
	echo "run_time_s $$(( $$(date +%s) - start ))" >> $(PNR_DIR)/synth/summary.txt; \
	if [ $$status -ne 0 ]; then tail -20 $(PNR_DIR)/synth/synth.log; echo "synthesis: exit $$status"; exit 1; fi
	$(call GATESYN_CHECK,$(PNR_DIR)/synth)
	$(call GATESYN_SLACK,$(PNR_DIR)/synth)

# UNITS
# The reduced build is synthesized with every unit instance of kv_engine kept
# as a module, with the ports of its text and nothing optimized across them.
# Each unit instance is laid out alone from that netlist, and each unit
# module is proved in its place: the reference is the engine with every
# other unit as a black box, the netlist is the engine's own module with the
# unit's module and the same boxes. The check named glue takes the engine's
# own logic with every unit boxed.
# UNITS_SYNTH=apart synthesizes the engine once for each unit instead, with
# that unit kept and the others boxed, for less memory. Each such run has
# its own copy of the engine's logic, so that copy is proved as well, and
# the glue run's engine module and the unit modules are then joined into
# one netlist. The layout takes whole mode only.
# The checks take no hints, because the stages of a run describe its whole
# flattened design, and on the reorder buffer they made the check slower.
UNITS_DIR      := $(IMPL_DIR)/units
UNITS_RTL_LIST  = $(UNITS_DIR)/$(RTL_PNR_LIST)
UNITS_NETLIST  := $(UNITS_DIR)/synth/$(IMPL_TOP).v
UNITS_SYNTH    ?= whole
UNITS_JOBS     ?= 2
UNITS_THREADS  ?= 2
UNIT_WALL_S    ?= 1800
UNIT_RSS_GB    ?= 6
UNIT_NETLIST    = python3 $(CURDIR)/tools/unit_netlist.py
UNIT_MODULES   ?= $(shell $(UNIT_NETLIST) units rtl/$(IMPL_TOP).sv rtl --modules | sort -u)
UNIT_INSTANCES ?= $(shell $(UNIT_NETLIST) units rtl/$(IMPL_TOP).sv rtl | cut -d' ' -f2)
UNIT_RESULTS    = $(addprefix $(UNITS_DIR)/check/,$(addsuffix /result.txt,glue $(UNIT_MODULES)))
ifeq ($(UNITS_SYNTH),apart)
UNIT_RESULTS   += $(addprefix $(UNITS_DIR)/check/,$(addsuffix /glue/result.txt,$(UNIT_MODULES)))
UNIT_OWN_GLUE  := --own-glue
endif

# Layout of one unit instance: UNIT=u_rob
LAYOUT_DIR     := $(UNITS_DIR)/layout
LAYOUT_JOBS    ?= 2
LAYOUT_THREADS ?= 4
LAYOUT_CAP_MB  ?= 8192
LAYOUT_LARGE   ?= 200000
LAYOUT_LARGE_THREADS ?= 2
UNIT           ?= u_flush_ctrl

# Equivalence of the routed units, in the engine module of the synthesis
ROUTED_DIR     := $(UNITS_DIR)/routed
ROUTED_NETLIST := $(ROUTED_DIR)/$(IMPL_TOP).v

.PHONY: pnr pnr-synth-units pnr-layout-units pnr-layout-unit pnr-budget pnr-equivalence-routed pnr-report
.PHONY: pnr-equivalence-units pnr-equivalence-units-check
.PRECIOUS: $(UNITS_DIR)/check/%/synth/$(IMPL_TOP).v

# One synthesis of the reduced build that keeps every unit as a module
define UNITS_SYNTH_STEPS
	rm -rf $(UNITS_DIR) && mkdir -p $(UNITS_DIR)/synth $(UNITS_DIR)/check
	cp -r rtl $(UNITS_DIR)/rtl
	@start=$$(date +%s); \
	$(call GATESYN_RUN,$(UNITS_RTL_LIST),$(UNITS_DIR)/synth,$(foreach module,$(UNIT_MODULES),-keep $(module))) \
	  > $(UNITS_DIR)/synth/synth.log 2>&1; status=$$?; \
	echo "run_time_s $$(( $$(date +%s) - start ))" >> $(UNITS_DIR)/synth/summary.txt; \
	if [ $$status -ne 0 ]; then tail -20 $(UNITS_DIR)/synth/synth.log; echo "synthesis: exit $$status"; exit 1; fi
	test -s $(UNITS_NETLIST)
	@if grep 'SDC-002' $(UNITS_DIR)/synth/synth.log; then echo "synthesis: the SDC reader skipped a line of $(IMPL_SDC)"; exit 1; fi
	@grep -h 'FLOW-040' $(UNITS_DIR)/synth/synth.log
	@grep -v '^path ' $(UNITS_DIR)/synth/summary.txt
endef

# PLACE AND ROUTE
# Synthesis keeps the units, every unit is laid out (the large ones one at a time),
# the routed units are proved in the engine, and the report reader fails on
# any miss, missing figure or unproved unit, and on a budget that does not
# fit. The flat synthesis of the reduced build then times the paths between
# units and the engine's own logic, and its netlist runs the gate-level
# tests. Both must pass too. A failed step does not stop the others, so that
# the table shows every unit. The boundary check that pnr-budget runs is
# shown in the report but does not fail pnr.
pnr:
	@if [ -s $(UNITS_NETLIST) ] && diff -rq rtl $(UNITS_DIR)/rtl > /dev/null \
	  && [ $(UNITS_NETLIST) -nt $(IMPL_SDC) ] && [ $(UNITS_NETLIST) -nt $(CURDIR)/tools/synth.tcl ]; then \
	  echo "pnr: the synthesis in $(UNITS_DIR) is of the present rtl/, constraints and script, and is kept"; \
	else $(MAKE) --no-print-directory pnr-synth-units; fi
	rm -f $(UNITS_DIR)/flat.status $(UNITS_DIR)/gls.status
	-$(MAKE) --no-print-directory pnr-budget
	-$(MAKE) --no-print-directory pnr-layout-units
	-$(MAKE) --no-print-directory pnr-equivalence-routed
	$(MAKE) --no-print-directory pnr-synth; echo $$? > $(UNITS_DIR)/flat.status
	$(MAKE) --no-print-directory gls; echo $$? > $(UNITS_DIR)/gls.status
	$(MAKE) --no-print-directory pnr-report

pnr-synth-units:
	$(UNITS_SYNTH_STEPS)

# Units over LAYOUT_LARGE cells are laid out one at a time with fewer
# threads, because detailed routing of register read with four threads
# reached the memory cap. They run beside the others, and within each group
# the largest units start first, so that the last of them does not run
# alone. A group with no unit is skipped, because make with no target would
# build the default goal.
pnr-layout-units:
	test -s $(UNITS_NETLIST)
	$(UNIT_NETLIST) sizes $(UNITS_NETLIST) --top $(IMPL_TOP) > $(UNITS_DIR)/sizes.txt
	@small=$$(sort -rn -k 2 $(UNITS_DIR)/sizes.txt | awk '$$2 <= $(LAYOUT_LARGE) {print "$(LAYOUT_DIR)/" $$1 "/signoff.txt"}'); \
	large=$$(sort -rn -k 2 $(UNITS_DIR)/sizes.txt | awk '$$2 > $(LAYOUT_LARGE) {print "$(LAYOUT_DIR)/" $$1 "/signoff.txt"}'); \
	first=0; second=0; \
	if [ -n "$$large" ]; then \
	  $(MAKE) --no-print-directory -j 1 -k LAYOUT_THREADS=$(LAYOUT_LARGE_THREADS) $$large & alone=$$!; fi; \
	if [ -n "$$small" ]; then $(MAKE) --no-print-directory -j $(LAYOUT_JOBS) -k $$small; first=$$?; fi; \
	if [ -n "$$large" ]; then wait $$alone; second=$$?; fi; \
	[ $$first -eq 0 ] && [ $$second -eq 0 ]

pnr-layout-unit: $(LAYOUT_DIR)/$(UNIT)/signoff.txt

# Arrival and required times at every unit port bit of the synthesis that
# keeps the units, timed with the engine's constraints alone. Each bit that
# crosses between units then gets the share of the side its logic is on,
# from the depths of the boundary check (tools/unit_netlist.py budget):
# an output launched from a register an early share, an input that ends at
# a register a late one. budget.txt holds every row with its reason, and
# delays/ the port delays of each unit for syn/kv_unit.sdc. The target
# fails if the boundary check fails or a bit's share does not fit.
# BUDGET_HOLD_ROOM is the WC delay of the hold buffers that keep an output
# steady for 100 ps at BC: the kit's buffers are up to 2.4 times slower at
# SS than at FF, so 100 ps at BC takes up to 240 ps at WC.
BUDGET_DIR       := $(UNITS_DIR)/budget
BUDGET_PERIOD    := 2778
BUDGET_WIRE      := 150
BUDGET_FLOOR     := 150
BUDGET_HOLD_ROOM := 240
BUDGET_DELAYS    := $(BUDGET_DIR)/delays

pnr-budget:
	test -s $(UNITS_NETLIST)
	rm -rf $(BUDGET_DIR) && mkdir -p $(BUDGET_DIR)
	$(MAKE) --no-print-directory pnr-boundary; echo $$? > $(BUDGET_DIR)/boundary.status
	test -s $(BOUNDARY_DIR)/cells/bits.txt
	$(UNIT_NETLIST) ports $(UNITS_NETLIST) --top $(IMPL_TOP) --unit all --output $(BUDGET_DIR)/ports > /dev/null
	BUDGET_LIBS="$(ASAP7_SLOW_LIBS)" BUDGET_NETLIST=$(UNITS_NETLIST) BUDGET_SDC=$(IMPL_SDC) \
	  BUDGET_OUTPUT=$(BUDGET_DIR)/pins.txt $(ROUTER_EXE) -no_init -threads $(IMPL_THREADS) -exit $(CURDIR)/syn/budget.tcl \
	  > $(BUDGET_DIR)/sta.log 2>&1 || { tail -20 $(BUDGET_DIR)/sta.log; exit 1; }
	test -s $(BUDGET_DIR)/pins.txt
	$(UNIT_NETLIST) budget --pins $(BUDGET_DIR)/pins.txt --bits $(BOUNDARY_DIR)/cells/bits.txt --delays $(BUDGET_DELAYS) \
	  --period $(BUDGET_PERIOD) --wire $(BUDGET_WIRE) --floor $(BUDGET_FLOOR) --hold-room $(BUDGET_HOLD_ROOM) \
	  --allowance $(BOUNDARY_CELL_DEPTH) > $(BUDGET_DIR)/budget.txt; echo $$? > $(BUDGET_DIR)/budget.status
	@grep -v '^miss ' $(BUDGET_DIR)/budget.txt | tail -1
	@test "$$(cat $(BUDGET_DIR)/boundary.status)" = 0 || { echo "pnr-budget: the boundary check fails ($(BOUNDARY_DIR)/cells/boundary.txt)"; exit 1; }
	@test "$$(cat $(BUDGET_DIR)/budget.status)" = 0 || { echo "pnr-budget: the budget does not fit ($(BUDGET_DIR)/budget.txt)"; exit 1; }

# UNIT TIMING BEFORE LAYOUT
# Each unit's module, as the synthesis of the engine built it in its place,
# is synthesized again alone with the port delays of its layout
# (syn/kv_unit.sdc with the budget's tables) and must meet the clock. With
# UNITS_SYNTH=apart the module comes from the engine run that kept that unit
# and boxed the others (make pnr-equivalence-units UNITS_SYNTH=apart, which
# also joins the netlist that make pnr-budget reads). The SDC reads
# -reference_pin as the clock at that pin, which is ideal here, and any
# other line that the SDC reader skips fails the unit. A unit with no timed
# path fails too.
UNIT_TIMING_DIR := $(UNITS_DIR)/timing
UNIT_PAIRS      ?= $(shell $(UNIT_NETLIST) units rtl/$(IMPL_TOP).sv rtl | tr ' ' ':')

.PHONY: pnr-units-timing

pnr-units-timing:
	test -d $(BUDGET_DELAYS) && test -d $(BUDGET_DIR)/ports
	rm -rf $(UNIT_TIMING_DIR) && mkdir -p $(UNIT_TIMING_DIR)
	-$(MAKE) --no-print-directory -j $(UNITS_JOBS) -k IMPL_THREADS=$(UNITS_THREADS) \
	  $(foreach pair,$(UNIT_PAIRS),$(UNIT_TIMING_DIR)/$(word 2,$(subst :, ,$(pair)))/summary.txt)
	@{ echo "unit wns_ps tns_ps cells run_time_s"; \
	for unit in $(foreach pair,$(UNIT_PAIRS),$(word 2,$(subst :, ,$(pair)))); do \
	  summary=$(UNIT_TIMING_DIR)/$$unit/summary.txt; \
	  if [ -s $$summary ]; then \
	    echo "$$unit $$(awk '{value[$$1] = $$2} END {print value["wns_ps"], value["tns_ps"], value["cells"], value["run_time_s"]}' $$summary)"; \
	  else echo "$$unit - - - -"; fi; \
	done; } > $(UNIT_TIMING_DIR)/units.txt
	@cat $(UNIT_TIMING_DIR)/units.txt
	@awk 'NR > 1 && !($$2 ~ /^-?[0-9.]+$$/ && $$2 >= 0 && $$2 < 1e6) {bad = 1} END {exit bad}' $(UNIT_TIMING_DIR)/units.txt \
	  || { echo "pnr-units-timing: a unit misses the clock, has no timed path or no result"; exit 1; }

# Steps for unit $(1) from the engine netlist $(2)
define UNIT_TIMING_STEPS
	rm -rf $$(@D) && mkdir -p $$(@D)/in
	$$(UNIT_NETLIST) extract $(2) --top $$(IMPL_TOP) --unit $(1) --output $$(@D)/in/unit.v > $$(@D)/module.txt
	cp $$(BUDGET_DIR)/ports/$(1).txt $$(@D)/in/ports.txt
	cp $$(BUDGET_DELAYS)/$(1).txt $$(@D)/in/delays.txt
	@start=$$$$(date +%s); \
	UNIT=$(1) UNIT_PORTS=$$(@D)/in/ports.txt UNIT_DELAYS=$$(@D)/in/delays.txt \
	gatesyn --run-record $$(@D)/run.json $$(CURDIR)/tools/unit_synth.tcl -netlist $$(@D)/in/unit.v \
	  -module $$$$(cat $$(@D)/module.txt) -sdc $$(CURDIR)/syn/kv_unit.sdc -read_dir $$(@D)/in -out $$(@D)/synth \
	  -threads $$(IMPL_THREADS) $$(foreach lib,$$(ASAP7_SLOW_LIBS),-lib $$(lib)) \
	  $$(foreach cell,$$(ASAP7_DONT_USE),-dont_use '$$(cell)') > $$(@D)/synth.log 2>&1; status=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$status -ne 0 ]; then tail -20 $$(@D)/synth.log; echo "unit timing $(1): exit $$$$status"; exit 1; fi; \
	if grep 'SDC-002' $$(@D)/synth.log | grep -v -e '-reference_pin is read as the clock at that pin'; then \
	  echo "unit timing $(1): the SDC reader skipped a line"; exit 1; fi; \
	{ cat $$(@D)/synth/summary.txt; echo "run_time_s $$$$seconds"; } > $$@.part && mv $$@.part $$@
endef

define UNIT_TIMING_RULE
$$(UNIT_TIMING_DIR)/$(2)/summary.txt: $(if $(filter apart,$(UNITS_SYNTH)),$$(UNITS_DIR)/check/$(1)/synth/$$(IMPL_TOP).v,$$(UNITS_NETLIST))
$(call UNIT_TIMING_STEPS,$(2),$$<)
endef
$(foreach pair,$(UNIT_PAIRS),$(eval $(call UNIT_TIMING_RULE,$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair))))))

# BOUNDARY RULE
# A path between units may have logic on one side of the boundary only, and
# no path may pass through a unit. pnr-boundary checks the synthesis that
# keeps the units, with buffers and inverters left out of the depth.
# boundary-rtl checks the elaborated RTL of the reduced build in minutes,
# with every unit kept and its word-level cells weighed in levels of
# two-input gates. The allowance on the side that has no logic is a mask
# or a four-way mux on a flopped select (the widest that the rule means, one
# per thread): two levels of 2:1 muxes in the RTL, and in library cells a
# select decode, an AND-OR and an OR. The exempt paths, with their reasons,
# are in syn/boundary_exceptions.json.
BOUNDARY_DIR        := $(IMPL_DIR)/boundary
BOUNDARY_RTL_LIST   ?= $(CURDIR)/$(RTL_PNR_LIST)
BOUNDARY_RTL_DEPTH  := 2
BOUNDARY_CELL_DEPTH := 3
BOUNDARY_CELLS      := --register 'DFF*' 'DHL*' 'DLL*' 'ASYNC_DFF*' 'SDF*' 'ICG*' --buffer 'BUF*' 'INV*' 'HB*' \
                       --constant 'TIE*' --logic '*_ASAP7_75t_*'
BOUNDARY_CHECK       = python3 $(CURDIR)/syn/boundary.py --exceptions $(CURDIR)/syn/boundary_exceptions.json

# The width of an issued micro-op, whose top bit is its valid
define BOUNDARY_WIDTHS
	yosys -q -p "read_slang --top kv_boundary_widths -F $(1) $(CURDIR)/syn/boundary_widths.sv; write_json $(2)/widths.json" \
	  > $(2)/widths.log 2>&1 || { tail -20 $(2)/widths.log; exit 1; }
endef

.PHONY: boundary-rtl pnr-boundary

# Thread select unrolls more than slang's default of 4,000 loop steps, so
# the limit is raised.
boundary-rtl:
	rm -rf $(BOUNDARY_DIR)/rtl && mkdir -p $(BOUNDARY_DIR)/rtl
	$(call BOUNDARY_WIDTHS,$(BOUNDARY_RTL_LIST),$(BOUNDARY_DIR)/rtl)
	@start=$$(date +%s); \
	yosys -q -l $(BOUNDARY_DIR)/rtl/yosys.log -p "read_slang --top $(IMPL_TOP) -F $(BOUNDARY_RTL_LIST) \
	  --ignore-assertions --unroll-limit 1000000 --keep-hierarchy; hierarchy -top $(IMPL_TOP); \
	  setattr -mod -set keep_hierarchy 1 $(IMPL_TOP)/c:u_* %M; flatten -noscopeinfo; opt_clean; \
	  write_json $(BOUNDARY_DIR)/rtl/design.json" > /dev/null 2>&1 \
	  || { tail -20 $(BOUNDARY_DIR)/rtl/yosys.log; echo "boundary: the RTL was not elaborated"; exit 1; }; \
	echo "boundary: elaborated in $$(( $$(date +%s) - start )) s"
	$(BOUNDARY_CHECK) $(BOUNDARY_DIR)/rtl/design.json --widths $(BOUNDARY_DIR)/rtl/widths.json \
	  --expect $$($(UNIT_NETLIST) units $(dir $(BOUNDARY_RTL_LIST))$(IMPL_TOP).sv $(dir $(BOUNDARY_RTL_LIST)) | cut -d' ' -f2) \
	  --allowance $(BOUNDARY_RTL_DEPTH) --bits $(BOUNDARY_DIR)/rtl/bits.txt --output $(BOUNDARY_DIR)/rtl/boundary.txt

pnr-boundary:
	test -s $(UNITS_NETLIST)
	rm -rf $(BOUNDARY_DIR)/cells && mkdir -p $(BOUNDARY_DIR)/cells
	$(call BOUNDARY_WIDTHS,$(UNITS_RTL_LIST),$(BOUNDARY_DIR)/cells)
	$(BOUNDARY_CHECK) $(UNITS_NETLIST) --netlist --top $(IMPL_TOP) $(BOUNDARY_CELLS) \
	  --expect $$($(UNIT_NETLIST) units $(UNITS_DIR)/rtl/$(IMPL_TOP).sv $(UNITS_DIR)/rtl | cut -d' ' -f2) \
	  --widths $(BOUNDARY_DIR)/cells/widths.json --allowance $(BOUNDARY_CELL_DEPTH) \
	  --bits $(BOUNDARY_DIR)/cells/bits.txt --output $(BOUNDARY_DIR)/cells/boundary.txt

# The flow runs under a memory cap, and its figures are copied out only if
# it came to its end. Whether they pass is for the report. The flow gets no
# make options from here, because with jobs of make it looks for the SDC of
# a step before the step has written it.
$(LAYOUT_DIR)/%/signoff.txt: $(UNITS_NETLIST) $(BUDGET_DELAYS)/%.txt $(wildcard $(CURDIR)/syn/config.mk $(CURDIR)/syn/kv_unit.sdc $(CURDIR)/syn/*.tcl) \
  $(CURDIR)/tools/routed_repair.tcl
	rm -rf $(@D) && mkdir -p $(@D)/in
	$(UNIT_NETLIST) extract $(UNITS_NETLIST) --top $(IMPL_TOP) --unit $* --output $(@D)/in/unit.v > $(@D)/module.txt
	$(UNIT_NETLIST) ports $(UNITS_NETLIST) --top $(IMPL_TOP) --unit $* --output $(@D)/ports.txt > /dev/null
	@start=$$(date +%s); \
	python3 $(CURDIR)/syn/run_capped.py --cap-mb $(LAYOUT_CAP_MB) --peak $(@D)/peak_mb.txt -- \
	  /usr/bin/time -v -o $(@D)/time.txt \
	  env -u MAKEFLAGS -u MFLAGS make --no-print-directory -C $(@D) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(@D)/flow OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(LAYOUT_THREADS) \
	  SYNTH_NETLIST_FILES=$(@D)/in/unit.v UNIT=$* UNIT_MODULE=$$(cat $(@D)/module.txt) UNIT_PORTS=$(@D)/ports.txt \
	  UNIT_DELAYS=$(BUDGET_DELAYS)/$*.txt \
	  finish > $(@D)/flow.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ]; then tail -20 $(@D)/flow.log; echo "layout $*: exit $$status after $$seconds s"; exit 1; fi; \
	{ cat $(@D)/flow/reports/asap7/$*/base/signoff.txt; \
	  echo "run_time_s $$seconds"; \
	  echo "peak_mb $$(cat $(@D)/peak_mb.txt)"; } > $@.part && mv $@.part $@
	@cat $@

pnr-equivalence-routed:
	test -s $(UNITS_NETLIST)
	rm -rf $(ROUTED_DIR) && mkdir -p $(ROUTED_DIR)/check
	$(UNIT_NETLIST) routed $(UNITS_NETLIST) --top $(IMPL_TOP) --layouts $(LAYOUT_DIR) \
	  --output $(ROUTED_NETLIST) --modules $(ROUTED_DIR)/modules.txt
	-$(MAKE) --no-print-directory -j $(UNITS_JOBS) -k IMPL_THREADS=$(UNITS_THREADS) \
	  $$(for module in glue $$(cat $(ROUTED_DIR)/modules.txt); do echo $(ROUTED_DIR)/check/$$module/result.txt; done)
	$(UNIT_NETLIST) report $(UNITS_DIR)/rtl/$(IMPL_TOP).sv $(UNITS_DIR)/rtl $(ROUTED_DIR)/check

pnr-report:
	python3 $(CURDIR)/tools/pnr_report.py --sizes $(UNITS_DIR)/sizes.txt --layouts $(LAYOUT_DIR) \
	  --proofs $(ROUTED_DIR)/check/units.txt --budget $(BUDGET_DIR) \
	  --flat $(UNITS_DIR)/flat.status --gls $(UNITS_DIR)/gls.status --output $(UNITS_DIR)/pnr.txt

# UNIT EQUIVALENCE OF THE SYNTHESIS
pnr-equivalence-units:
	@test "$(UNITS_SYNTH)" = whole -o "$(UNITS_SYNTH)" = apart || { echo "UNITS_SYNTH is whole or apart"; exit 1; }
	@test "$(UNIT_RSS_GB)" -le 6 || { echo "UNIT_RSS_GB is at most 6"; exit 1; }
ifeq ($(UNITS_SYNTH),whole)
	$(UNITS_SYNTH_STEPS)
else
	rm -rf $(UNITS_DIR) && mkdir -p $(UNITS_DIR)/synth $(UNITS_DIR)/check
	cp -r rtl $(UNITS_DIR)/rtl
endif
	-$(MAKE) --no-print-directory -j $(UNITS_JOBS) -k IMPL_THREADS=$(UNITS_THREADS) UNIT_MODULES="$(UNIT_MODULES)" \
	  $(UNIT_RESULTS)
	$(MAKE) --no-print-directory pnr-equivalence-units-check
ifeq ($(UNITS_SYNTH),apart)
	$(UNIT_NETLIST) join $(UNITS_DIR)/rtl/$(IMPL_TOP).sv $(UNITS_DIR)/rtl --top $(IMPL_TOP) \
	  --glue $(UNITS_DIR)/check/glue/synth/$(IMPL_TOP).v --output $(UNITS_NETLIST) \
	  $(foreach module,$(sort $(UNIT_MODULES)),$(UNITS_DIR)/check/$(module)/synth/$(IMPL_TOP).v)
endif

pnr-equivalence-units-check:
	$(UNIT_NETLIST) report $(UNITS_DIR)/rtl/$(IMPL_TOP).sv $(UNITS_DIR)/rtl $(UNITS_DIR)/check $(UNIT_OWN_GLUE)

# Job lines shared by every check
EQUIV_JOB_COMMON = echo "verilog_design1_top: '$(IMPL_TOP)'"; \
  echo "verilog_design2_top: '$(IMPL_TOP)'"; \
  echo "liberty_files: [$(ASAP7_LIB_LIST)]"; \
  echo "mode: replace"; \
  echo "golden_x: dont_care"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "reset: {rst_n: 0}"; \
  echo "reset_cycles: 2";

# Reference in folder $(1) with the units $(2) as black boxes
define UNIT_REFERENCE
	rm -rf $(1)/in $(1)/job.yaml $(1)/eqcheck.log $(1)/eqcheck.work.* $(1)/report.json $(1)/result.txt $(1)/cells.txt
	mkdir -p $(1)/in
	gatesyn ref --top $(IMPL_TOP) --ignore-assertions --boxes-by-parameters --threads $(UNITS_THREADS) \
	  $(foreach module,$(2),--blackbox $(module)) \
	  --findings $(1)/in/ref.found -o $(1)/in/ref.v -F $(UNITS_RTL_LIST) > $(1)/ref.log 2>&1 \
	  || { tail -20 $(1)/ref.log; exit 1; }
endef

# Netlist in folder $(1) for the unit module $(2), or glue, from the netlist $(3)
define UNIT_SLICE
	$(UNIT_NETLIST) slice $(UNITS_DIR)/rtl/$(IMPL_TOP).sv $(UNITS_DIR)/rtl --top $(IMPL_TOP) --unit $(2) \
	  --netlist $(3) --reference $(1)/in/ref.v --boxes $(1)/in/ref.v.boxes \
	  --output $(1)/in/netlist.v --cells $(1)/cells.txt
endef

# Check in folder $(1). The result holds the checker's exit status and
# seconds, and a step that breaks before the checker leaves none, which
# fails the table. The checker stays in the group of make, so that stopping
# make stops it too.
define UNIT_CHECK
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	  $(EQUIV_JOB_COMMON) \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: $(UNIT_WALL_S)"; \
	  echo "budget_rss_gb: $(UNIT_RSS_GB)"; \
	  echo "threads: $(UNITS_THREADS)"; \
	} > $(1)/job.yaml
	@start=$$(date +%s); \
	cd $(1) && timeout --foreground -k 30 $$(( $(UNIT_WALL_S) + 300 )) eqcheck --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	echo "$$status $$(( $$(date +%s) - start ))" > result.txt; \
	echo "check $(1): exit $$status"; grep -h 'Verdict' eqcheck.log | cut -c1-160
endef

ifeq ($(UNITS_SYNTH),apart)
# The engine with one unit kept and the others boxed, or all boxed for glue
$(UNITS_DIR)/check/%/synth/$(IMPL_TOP).v:
	rm -rf $(@D) && mkdir -p $(@D)
	@start=$$(date +%s); \
	$(call GATESYN_RUN,$(UNITS_RTL_LIST),$(@D), \
	  $(foreach module,$(filter-out $*,$(UNIT_MODULES)),-blackbox $(module)) $(if $(filter glue,$*),,-keep $*)) \
	  > $(UNITS_DIR)/check/$*/synth.log 2>&1; status=$$?; \
	echo "run_time_s $$(( $$(date +%s) - start ))" >> $(@D)/summary.txt; \
	if [ $$status -ne 0 ]; then tail -20 $(UNITS_DIR)/check/$*/synth.log; echo "synthesis: exit $$status"; exit 1; fi

$(UNITS_DIR)/check/%/result.txt: $(UNITS_DIR)/check/%/synth/$(IMPL_TOP).v
	$(call UNIT_REFERENCE,$(@D),$(filter-out $*,$(UNIT_MODULES)))
	$(call UNIT_SLICE,$(@D),$*,$<)
	$(call UNIT_CHECK,$(@D))

$(UNITS_DIR)/check/%/glue/result.txt: $(UNITS_DIR)/check/%/synth/$(IMPL_TOP).v
	$(call UNIT_REFERENCE,$(@D),$(UNIT_MODULES))
	$(call UNIT_SLICE,$(@D),glue,$<)
	$(call UNIT_CHECK,$(@D))
else
$(UNITS_DIR)/check/%/result.txt:
	$(call UNIT_REFERENCE,$(@D),$(filter-out $*,$(UNIT_MODULES)))
	$(call UNIT_SLICE,$(@D),$*,$(UNITS_NETLIST))
	$(call UNIT_CHECK,$(@D))
endif

$(ROUTED_DIR)/check/%/result.txt:
	$(call UNIT_REFERENCE,$(@D),$(filter-out $*,$(UNIT_MODULES)))
	$(call UNIT_SLICE,$(@D),$*,$(ROUTED_NETLIST))
	$(call UNIT_CHECK,$(@D))
