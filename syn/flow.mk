# Synthesis and layout on the stock OpenROAD flow for IHP SG13G2.
FLOW_HOME ?= $(error FLOW_HOME must point to the OpenROAD flow)
PDK_ROOT  ?= $(error PDK_ROOT must point to the PDK installation)
SYN_DIR   := $(OUT)/syn
SYN_FILES  = $(shell grep -v '^[[:space:]]*$$' $(ROOT)/rtl/sources.f)
STD_LIB    = $(FLOW_HOME)/platforms/ihp-sg13g2/lib

include $(ROOT)/syn/sram.mk

# The sign-off corners are those that config.mk gives the flow.
SIGNOFF_CORNERS := $(shell sed -n 's/^export CORNERS *= *//p' $(ROOT)/syn/config.mk)
CHECK_FIGURES    = $(PYTHON) $(ROOT)/syn/check_figures.py

# Synthesis reads a copy of the RTL, because a long layout must not pick up
# edits made to the tree while it runs. The copy keeps the file times, so the
# flow skips synthesis when nothing has changed.
define snapshot_rtl
	@mkdir -p $(1)/src
	@rm -rf $(1)/src/rtl
	@cp -a $(ROOT)/rtl $(1)/src/rtl
endef

define run_orfs
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(1) \
	  FGR_VERILOG_FILES="$(addprefix $(SYN_DIR)/src/,$(SYN_FILES))" \
	  FGR_NUM_CHAINS=$(NUM_CHAINS) FGR_FFT_LOG2_MAX=$(FFT_LOG2_MAX) \
	  NUM_CORES=$(JOBS) $(2)
endef

ORFS_RESULTS = $(1)/results/ihp-sg13g2/fgr_top/base
ORFS_REPORTS = $(1)/reports/ihp-sg13g2/fgr_top/base

# SYNTHESIS
# make place and make pnr start from the netlist whatever its slack, so that a
# failing path can be looked at after placement. make synth fails on it.
.PHONY: synth-netlist

synth: synth-netlist
	@$(CHECK_FIGURES) synth $(SYN_DIR)/sta.log > $(SYN_DIR)/check.txt; status=$$?; \
	  sed 's/^/make synth BUILD=$(BUILD): /' $(SYN_DIR)/check.txt | tee -a $(SYN_DIR)/summary.txt; exit $$status

synth-netlist:
	$(call snapshot_rtl,$(SYN_DIR))
	@$(call run_orfs,$(SYN_DIR),synth) > $(SYN_DIR)/orfs.log 2>&1 \
	  || { tail -40 $(SYN_DIR)/orfs.log; echo "synth $(BUILD) FAIL (see $(SYN_DIR)/orfs.log)"; exit 1; }
	@$(PYTHON) $(ROOT)/syn/synth_units.py $(call ORFS_REPORTS,$(SYN_DIR))/synth_stat.txt \
	  > $(SYN_DIR)/units.txt || { echo "synth $(BUILD) FAIL cell report"; exit 1; }
	@FGR_SLOW_LIBS="$(STD_LIB)/sg13g2_stdcell_slow_1p08V_125C.lib $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)" \
	  FGR_NETLIST=$(call ORFS_RESULTS,$(SYN_DIR))/1_2_yosys.v FGR_SDC=$(ROOT)/syn/constraint.sdc \
	  FGR_REPORT=$(SYN_DIR)/timing_slow.rpt \
	  sta -no_init -exit $(ROOT)/syn/sta_synth.tcl > $(SYN_DIR)/sta.log 2>&1 \
	  || { tail -20 $(SYN_DIR)/sta.log; echo "synth $(BUILD) FAIL timing"; exit 1; }
	@sed 's/^/make synth BUILD=$(BUILD): /' $(SYN_DIR)/units.txt | tee $(SYN_DIR)/summary.txt
	@awk -v b=$(BUILD) '/^SLACK_ALL/ {print "make synth BUILD=" b ": worst setup slack, slow corner, all paths: " $$2 " ns"} \
	  /^SLACK_DATA/ {print "make synth BUILD=" b ": worst setup slack, slow corner, paths not from i_rst_n: " $$2 " ns"} \
	  /^SLACK_REG/ {print "make synth BUILD=" b ": worst setup slack, slow corner, register to register: " $$2 " ns"} \
	  /^MACROS/ {print "make synth BUILD=" b ": SRAM macros " $$2} \
	  /^MACRO_CLOCK_PINS/ {print "make synth BUILD=" b ": SRAM clock pins timed as registers " $$2}' \
	  $(SYN_DIR)/sta.log | tee -a $(SYN_DIR)/summary.txt

# PLACEMENT
# The flow continues in the work area of make synth, so placement and layout
# start from its netlist and the synthesis is not run twice.
PLACE_CORNER    ?= slow
PLACE_ENDPOINTS ?= 20

place: synth-netlist
	@$(call run_orfs,$(SYN_DIR),3_4_place_resized) > $(SYN_DIR)/place.log 2>&1 \
	  || { tail -40 $(SYN_DIR)/place.log; echo "place $(BUILD) FAIL (see $(SYN_DIR)/place.log)"; exit 1; }
	@rm -f $(SYN_DIR)/place_report.txt
	@$(call run_orfs,$(SYN_DIR),run RUN_SCRIPT=$(ROOT)/syn/report_place.tcl RUN_LOG_NAME_STEM=fgr_place_report \
	  FGR_REPORT=$(SYN_DIR)/place_report.txt FGR_CORNER=$(PLACE_CORNER) FGR_ENDPOINTS=$(PLACE_ENDPOINTS)) \
	  > $(SYN_DIR)/place_report.log 2>&1; \
	  grep -q 'register-to-register setup slack' $(SYN_DIR)/place_report.txt 2>/dev/null \
	  || { tail -40 $(SYN_DIR)/place_report.log; echo "place $(BUILD) FAIL report"; exit 1; }
	@sed 's/^/make place BUILD=$(BUILD): /' $(SYN_DIR)/place_report.txt
	@$(CHECK_FIGURES) place $(SYN_DIR)/place_report.txt $(PLACE_CORNER) > $(SYN_DIR)/place_check.txt; \
	  status=$$?; sed 's/^/make place BUILD=$(BUILD): /' $(SYN_DIR)/place_check.txt; exit $$status

# LAYOUT
pnr: synth-netlist
	@$(call run_orfs,$(SYN_DIR),route) > $(SYN_DIR)/pnr.log 2>&1 \
	  || { tail -40 $(SYN_DIR)/pnr.log; echo "pnr $(BUILD) FAIL (see $(SYN_DIR)/pnr.log)"; exit 1; }
	@rm -f $(SYN_DIR)/pnr_report.txt
	@$(call run_orfs,$(SYN_DIR),run RUN_SCRIPT=$(ROOT)/syn/report_pnr.tcl RUN_LOG_NAME_STEM=fgr_pnr_report \
	  FGR_REPORT=$(SYN_DIR)/pnr_report.txt) > $(SYN_DIR)/pnr_report.log 2>&1; \
	  test -s $(SYN_DIR)/pnr_report.txt \
	  || { tail -40 $(SYN_DIR)/pnr_report.log; echo "pnr $(BUILD) FAIL report"; exit 1; }
	@sed 's/^/make pnr BUILD=$(BUILD): /' $(SYN_DIR)/pnr_report.txt | tee $(SYN_DIR)/pnr_summary.txt
	@$(CHECK_FIGURES) pnr $(SYN_DIR)/pnr_report.txt $(SIGNOFF_CORNERS) > $(SYN_DIR)/pnr_check.txt; \
	  status=$$?; sed 's/^/make pnr BUILD=$(BUILD): /' $(SYN_DIR)/pnr_check.txt | tee -a $(SYN_DIR)/pnr_summary.txt; \
	  exit $$status
