# DESIGN
export DESIGN_NAME     = fgr_top
export DESIGN_NICKNAME = fgr_top
export PLATFORM        = ihp-sg13g2

export VERILOG_FILES      = $(FGR_VERILOG_FILES)
export VERILOG_TOP_PARAMS = NUM_CHAINS $(FGR_NUM_CHAINS) FFT_LOG2_MAX $(FGR_FFT_LOG2_MAX)
export VERILOG_DEFINES    = -D FGR_SRAM_MACROS
export SDC_FILE           = $(DESIGN_DIR)/constraint.sdc

# SYNTHESIS
# The hierarchy is kept so that the cell report gives every unit. Yosys 0.69
# extracts FSMs again in the second coarse pass of a hierarchical run, leaves a
# flop without an output (fe's leading-one register) and then crashes in
# opt_clean, so that pass runs with -nofsm. The first pass still extracts them.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_HIERARCHICAL = 1
export SYNTH_ARGS         = -noabc -nofsm

# ABC's speed script filled the netlist with buffers that placement removes and
# sizes again, so the area script is used. The clock is met in placement.
export ABC_AREA = 1

# SRAM MACROS
include $(dir $(DESIGN_CONFIG))sram.mk

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_TYP_LIBS  = $(ADDITIONAL_LIBS)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)

# TIMING
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2

# The flow's own metric reports time the whole design at every stage, which
# takes many minutes on a million cells. make place and make pnr print their
# figures from their own scripts.
export SKIP_REPORT_METRICS = 1

# FLOORPLAN
# ABC's area script still puts a buffer behind most gates. The floorplan removes
# them instead of repairing timing on ideal wires over a million cells, and
# placement buffers and resizes the nets again.
export REMOVE_ABC_BUFFERS = 1

# The core is sized from the cell and macro area, and it sits 20 um inside the
# die because the IHP power ring needs that margin.
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 20
export PDN_TCL          = $(DESIGN_DIR)/pdn.tcl
export MACRO_PLACE_HALO = 20 20
export PLACE_DENSITY    = 0.60
export TNS_END_PERCENT  = 100

# RUN TIME
# The timing-driven global placement of the small build was still in its first
# repair after 95 minutes, so that mode and the routability-driven mode are off.
# Placement still repairs slew, capacitance and fanout.
export GPL_TIMING_DRIVEN      = 0
export GPL_ROUTABILITY_DRIVEN = 0

# TIMING REPAIR
# Setup and hold are repaired after the clock tree and again on the global
# routes. Only these two steps insert hold buffers, and the outputs' -0.30 ns
# minimum delays need them. The last-gasp pass of the setup repair is skipped
# for its run time on this cell count.
export SKIP_CTS_REPAIR_TIMING  = 0
export SKIP_INCREMENTAL_REPAIR = 0
export SKIP_LAST_GASP          = 1
