export PLATFORM        = asap7
export DESIGN_NAME     = kv_engine
export DESIGN_NICKNAME = kv_engine

# NETLIST AND CONSTRAINTS
# The netlist comes from the synthesis step of the build, which passes SYNTH_NETLIST_FILES.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(dir $(DESIGN_CONFIG))kv_engine.sdc

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# PLACEMENT
# Global placement is neither timing- nor routability-driven. With both on, the
# reduced build (about 770,000 cells) was still in global placement after
# 28 minutes and over 7.8 GB, which this machine cannot spare.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# REPAIR
# Incremental repair after global routing is skipped, because the router can
# stop with DRT-9419 after it on a clock that is missed by far.
export SKIP_INCREMENTAL_REPAIR = 1

# SIGNOFF
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
