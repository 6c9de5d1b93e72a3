# Synthesis and layout on the stock OpenROAD flow for IHP SG13G2.
FLOW_HOME ?= $(error FLOW_HOME must point to the OpenROAD flow)
PDK_ROOT  ?= $(error PDK_ROOT must point to the PDK installation)
SYN_DIR   := $(OUT)/syn
PNR_DIR   := $(OUT)/pnr
SYN_FILES  = $(shell grep -v '^[[:space:]]*$$' $(ROOT)/rtl/sources.f)
STD_LIB    = $(FLOW_HOME)/platforms/ihp-sg13g2/lib

include $(ROOT)/syn/sram.mk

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
synth:
	$(call snapshot_rtl,$(SYN_DIR))
	@$(call run_orfs,$(SYN_DIR),synth) > $(SYN_DIR)/orfs.log 2>&1 \
	  || { tail -40 $(SYN_DIR)/orfs.log; echo "synth $(BUILD) FAIL (see $(SYN_DIR)/orfs.log)"; exit 1; }
	@FGR_SLOW_LIBS="$(STD_LIB)/sg13g2_stdcell_slow_1p08V_125C.lib $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)" \
	  FGR_NETLIST=$(call ORFS_RESULTS,$(SYN_DIR))/1_2_yosys.v FGR_SDC=$(ROOT)/syn/constraint.sdc \
	  FGR_REPORT=$(SYN_DIR)/timing_slow.rpt \
	  sta -no_init -exit $(ROOT)/syn/sta_synth.tcl > $(SYN_DIR)/sta.log 2>&1 \
	  || { tail -20 $(SYN_DIR)/sta.log; echo "synth $(BUILD) FAIL timing"; exit 1; }
	@awk -v b=$(BUILD) '/^SLACK_ALL/ {print "make synth BUILD=" b ": worst setup slack, slow corner, all paths: " $$2 " ns"} \
	  /^SLACK_DATA/ {print "make synth BUILD=" b ": worst setup slack, slow corner, paths not from i_rst_n: " $$2 " ns"} \
	  /^CELLS/ {print "make synth BUILD=" b ": cells " $$2} \
	  /^MACROS/ {print "make synth BUILD=" b ": SRAM macros " $$2}' $(SYN_DIR)/sta.log | tee $(SYN_DIR)/summary.txt
	@grep -E 'Chip area|cells$$' $(call ORFS_REPORTS,$(SYN_DIR))/synth_stat.txt | tail -2 | \
	  sed 's/^ */make synth BUILD=$(BUILD): yosys /' | tee -a $(SYN_DIR)/summary.txt

# LAYOUT
# The layout starts from the netlist of make synth, so both report on the same
# gates and the synthesis is not run twice.
pnr: synth
	@mkdir -p $(PNR_DIR)
	@$(call run_orfs,$(PNR_DIR),route SYNTH_NETLIST_FILES=$(call ORFS_RESULTS,$(SYN_DIR))/1_2_yosys.v) \
	  > $(PNR_DIR)/orfs.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/orfs.log; echo "pnr $(BUILD) FAIL (see $(PNR_DIR)/orfs.log)"; exit 1; }
	@rm -f $(PNR_DIR)/pnr_report.txt
	@$(call run_orfs,$(PNR_DIR),run RUN_SCRIPT=$(ROOT)/syn/report_pnr.tcl FGR_REPORT=$(PNR_DIR)/pnr_report.txt) \
	  > $(PNR_DIR)/report.log 2>&1; \
	  test -s $(PNR_DIR)/pnr_report.txt \
	  || { tail -40 $(PNR_DIR)/report.log; echo "pnr $(BUILD) FAIL report"; exit 1; }
	@sed 's/^/make pnr BUILD=$(BUILD): /' $(PNR_DIR)/pnr_report.txt | tee $(PNR_DIR)/summary.txt
