export PLATFORM = asap7

# UNIT
# The reduced build is laid out unit by unit. UNIT names the instance of
# kv_engine (u_rob) and UNIT_MODULE the module that synthesis kept for it,
# whose netlist comes in as SYNTH_NETLIST_FILES.
export DESIGN_NAME     = $(UNIT_MODULE)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)
export SDC_FILE        = $(dir $(DESIGN_CONFIG))kv_unit.sdc

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN
# Units have thousands of ports, so pins go on two layers each way. Units
# whose pins need more edge than their cells give a core get a fixed die.
# Register read is mostly read muxes over its register files. At half
# utilization global routing found 95% of its die over capacity, and at a
# quarter 39% with peaks of 143%, where detailed routing began with about
# a million shorts, so it gets a fifth and a lower placement density.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
ifneq ($(filter $(UNIT),u_ctrl_apb),)
export DIE_AREA  = 0 0 40 40
export CORE_AREA = 2 2 38 38
else ifneq ($(filter $(UNIT),u_flush_ctrl u_commit_stage),)
export DIE_AREA  = 0 0 70 70
export CORE_AREA = 2 2 68 68
else ifneq ($(filter $(UNIT),u_dispatch),)
export DIE_AREA  = 0 0 140 140
export CORE_AREA = 2 2 138 138
else ifneq ($(filter $(UNIT),u_regread),)
export CORE_UTILIZATION = 20
export PLACE_DENSITY    = 0.30
else
export CORE_UTILIZATION = 50
endif

# PLACEMENT
# Global placement is not timing-driven, and routability-driven only for
# register read, to keep the large units within their share of memory and
# time.
export GPL_TIMING_DRIVEN      = 0
ifneq ($(filter $(UNIT),u_regread),)
export GPL_ROUTABILITY_DRIVEN = 1
else
export GPL_ROUTABILITY_DRIVEN = 0
endif

# REPAIR
# Hold is repaired with 10 ps to spare before routing, and again after the
# clock tree with a higher buffer limit, because every port of a unit needs
# its own hold delay and the small units have more port bits than cells.
# What routing takes from hold is mended by the repair on the routed wires
# below. The 20 ps that covered it before left hold buffers on registered
# outputs with an early share that the setup window at WC had no room for.
export HOLD_SLACK_MARGIN = 10
export POST_CTS_TCL      = $(dir $(DESIGN_CONFIG))repair_hold.tcl

# Setup repair works on the worst 5% of the failing endpoints only. With all
# of them, the repair after the clock tree took 1,398 s of the 1,473 s clock
# tree stage of rename, mostly on ports whose chains between units already
# miss in synthesis, and the units would not all finish in the time given
# to the layouts. The worst path of every unit is still repaired.
export TNS_END_PERCENT = 5

# Hold is repaired again after global routing, on the routed estimate of the
# wires. With the repair after the clock tree alone, two outputs of the
# scheduler cluster lost 23 ps of hold at BC to routing and missed by 3.5 ps.
export SKIP_INCREMENTAL_REPAIR = 0

# Every unit is repaired once more on its detailed routes. Before routing
# the clock tree and long port wires were timed up to 54 ps off, and
# registered outputs with an early share carry hold buffers that leave no
# room for that. Without this register read's select inputs missed setup at
# WC by 19.2 ps, five of its issue outputs missed hold at BC by up to
# 15.9 ps, and a kill output of the flush controller missed setup at WC by
# 0.6 ps.
export PRE_FILLCELL_TCL = $(dir $(DESIGN_CONFIG))../tools/routed_repair.tcl

# SIGNOFF
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
