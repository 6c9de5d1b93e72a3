# Fuengirola-OFDM build: lint, test, elab, synth and pnr for BUILD=large|small.
BUILD    ?= large
TEST     ?=
SEED     ?= 1
PLUSARGS ?=
JOBS     ?= 2

ifeq ($(BUILD),large)
  NUM_CHAINS   := 4
  FFT_LOG2_MAX := 9
else ifeq ($(BUILD),small)
  NUM_CHAINS   := 1
  FFT_LOG2_MAX := 7
else
  $(error BUILD must be large or small)
endif

# MACROS=1 builds the RAM wrappers on the SRAM macros, as synthesis does, with the
# behavioural models of rtl/lib/sram in place of the PDK's views.
MACROS ?= 0
ifeq ($(MACROS),1)
  SRAM_MODELS := $(sort $(wildcard rtl/lib/sram/*.sv))
  RAM_FLAGS   := +define+FGR_SRAM_MACROS $(SRAM_MODELS)
  SLANG_RAM   := -D FGR_SRAM_MACROS $(SRAM_MODELS)
  # Yosys takes the macros as black boxes, as synthesis does, and must find them.
  ELAB_RAM    := $(addprefix --blackboxed-module ,$(basename $(notdir $(filter rtl/lib/sram/RM_%,$(SRAM_MODELS)))))
  ELAB_MACROS := ; select -assert-min 1 t:RM_IHPSG13_*
  BUILD_NAME  := $(BUILD)-macros
else ifeq ($(MACROS),0)
  BUILD_NAME  := $(BUILD)
else
  $(error MACROS must be 0 or 1)
endif

ROOT      := $(abspath .)
OUT       ?= $(ROOT)/build/$(BUILD_NAME)
RESULTS   := $(OUT)/results$(if $(TEST),-$(TEST)).txt
PARAMS    := -GNUM_CHAINS=$(NUM_CHAINS) -GFFT_LOG2_MAX=$(FFT_LOG2_MAX)
PKG_SRC   := $(ROOT)/rtl/pkg/fgr_pkg.sv $(ROOT)/rtl/pkg/fgr_regs_pkg.sv
RTL_F     := $(ROOT)/rtl/$(BUILD).f
PYTHON    ?= python3
VERILATOR ?= verilator

# Simulation builds leave lint warnings to make lint. UNOPTFLAT only reports a
# slower evaluation order of split vectors. The large testbench tasks are marked
# no_inline_task, because Verilator otherwise copies them into every call site and
# the C++ build takes minutes. IMPURE is waived for them: they write testbench
# variables, and the unit logs were compared line for line with the inlined build.
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          -Wno-UNOPTFLAT -Wno-IMPURE --x-assign unique --x-initial unique \
          -O2 -CFLAGS -O1 -CFLAGS -march=x86-64

ifeq ($(wildcard dv/tests/$(BUILD).list),)
  $(error dv/tests/$(BUILD).list is missing)
endif
UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_TESTS  := $(shell cat dv/tests/$(BUILD).list)

# With the macros the unit benches are the same as without (ram_macro tests the macro
# wrappers), so the run is a short top-level list that writes and reads every memory
# that becomes a macro.
MACRO_TESTS := burst_qam256 backpressure reset_mid back_to_back_512 lms_drift
ifeq ($(MACROS),1)
  UNIT_TESTS :=
  TOP_TESTS  := $(MACRO_TESTS)
endif

.PHONY: lint test cover elab formal synth place pnr clean unit-% top-% formal-%

# LINT
# Width casts are written for parameter-dependent widths, so in one build they are
# the identity and slang calls them useless.
SLANG_WAIVERS := -Wno-useless-cast

lint:
	@mkdir -p $(OUT)/lint
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) $(RAM_FLAGS) --top-module fgr_top
	slang -f $(RTL_F) $(SLANG_RAM) --top fgr_top -q -Werror -Wextra $(SLANG_WAIVERS)

# TEST
ALL_TESTS := $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS))
SELECTED  := $(if $(TEST),$(if $(filter $(TEST),$(UNIT_TESTS)),unit-$(TEST),top-$(TEST)),$(ALL_TESTS))
PAR       ?= 1

test:
	@mkdir -p $(OUT)
	@rm -f $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(PAR) $(SELECTED) || true
	@$(PYTHON) dv/scripts/summary.py $(RESULTS) $(BUILD) $(SELECTED)

# one unit testbench: dv/unit/NAME/tb_NAME.sv with files.f (the RTL it needs), optional check.py
unit-%:
	@mkdir -p $(OUT)/unit/$*
	@$(VERILATOR) $(VFLAGS) $(PARAMS) $(PKG_SRC) -f dv/unit/$*/files.f \
	  dv/unit/$*/tb_$*.sv --top-module tb_$* -Mdir $(OUT)/unit/$*/obj \
	  > $(OUT)/unit/$*/build.log 2>&1 \
	  || { echo "unit-$* FAIL build" | tee -a $(RESULTS); tail -20 $(OUT)/unit/$*/build.log; exit 1; }
	@cd $(OUT)/unit/$* && timeout 1200 ./obj/Vtb_$* +seed=$(SEED) +outdir=$(OUT)/unit/$* $(PLUSARGS) \
	  > sim.log 2>&1; rc=$$?; \
	  if [ -f $(ROOT)/dv/unit/$*/check.py ] && [ $$rc -eq 0 ]; then \
	    $(PYTHON) $(ROOT)/dv/unit/$*/check.py $(OUT)/unit/$* >> sim.log 2>&1; rc=$$?; fi; \
	  grep -E '^(RESULT|MEASURE)' sim.log || true; \
	  if [ $$rc -eq 0 ] && grep -q '^RESULT PASS' sim.log && ! grep -q '^RESULT FAIL' sim.log; then \
	    echo "unit-$* PASS" | tee -a $(RESULTS); \
	  else echo "unit-$* FAIL (rc=$$rc)" | tee -a $(RESULTS); tail -30 sim.log; exit 1; fi

# one top-level test: the shared testbench with +TEST=NAME, then TOP_CHECK_NAME if it is set
TOP_CHECK_evm_float := dv/scripts/float_rx.py --frames .
TOP_CHECK_dc_hold_evm := dv/scripts/float_rx.py --frames .

$(OUT)/top/obj/Vtb_top: $(shell find rtl dv/tb -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)
	@mkdir -p $(OUT)/top
	@$(VERILATOR) $(VFLAGS) -f $(RTL_F) $(RAM_FLAGS) -f dv/tb/files.f --top-module tb_top -Mdir $(OUT)/top/obj \
	  > $(OUT)/top/build.log 2>&1 || { tail -30 $(OUT)/top/build.log; echo "top testbench FAIL build"; exit 1; }

top-%: $(OUT)/top/obj/Vtb_top
	@mkdir -p $(OUT)/top/$*
	@cd $(OUT)/top/$* && timeout 1800 ../obj/Vtb_top +TEST=$* +root=$(ROOT) +seed=$(SEED) +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 $(PLUSARGS) > sim.log 2>&1; rc=$$?; \
	  if [ -n "$(TOP_CHECK_$*)" ] && [ $$rc -eq 0 ]; then \
	    $(PYTHON) $(ROOT)/$(TOP_CHECK_$*) >> sim.log 2>&1; rc=$$?; fi; \
	  grep -E '^(RESULT|MEASURE)' sim.log || true; \
	  if [ $$rc -eq 0 ] && grep -q '^RESULT PASS' sim.log && ! grep -q '^RESULT FAIL' sim.log; then \
	    echo "top-$* PASS" | tee -a $(RESULTS); \
	  else echo "top-$* FAIL (rc=$$rc)" | tee -a $(RESULTS); tail -30 sim.log; exit 1; fi

# COVERAGE
# The test lists run again with Verilator's coverage in a build folder of their own,
# and every test's data is merged and reported per folder under rtl/. CI asks for
# line coverage only (COVER_TYPES=line), because toggle points double the build time.
# The covergroups of dv/tb/fgr_cov.svh are always built in. dv/scripts/cover.vlt leaves
# the testbenches' own lines and toggles uninstrumented.
COVER_TYPES ?= line toggle
COVER_OUT   := $(ROOT)/build/$(BUILD_NAME)/cover
ifneq ($(COVER),)
  VFLAGS += $(addprefix --coverage-,$(COVER)) $(ROOT)/dv/scripts/cover.vlt
endif

cover:
	@command -v verilator_coverage > /dev/null || { echo "coverage FAIL: verilator_coverage not found"; exit 1; }
	@rm -f $(COVER_OUT)/*/*/coverage.dat $(COVER_OUT)/merged.dat $(COVER_OUT)/coverage.txt
	@$(MAKE) --no-print-directory test OUT=$(COVER_OUT) COVER="$(COVER_TYPES) user"; status=$$?; \
	  $(PYTHON) dv/scripts/coverage.py $(COVER_OUT) \
	    $(COVER_OUT)/results$(if $(TEST),-$(TEST)).txt $(BUILD) "$(COVER_TYPES) user" $(SELECTED) \
	    || status=1; \
	  exit $$status

# ELAB
ELAB_CHECK := hierarchy -check -top fgr_top; proc; flatten; opt_clean; check -assert; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr
elab:
	@mkdir -p $(OUT)/elab
	@yosys -q -l $(OUT)/elab/yosys.log \
	  -p 'read_slang -f $(RTL_F) $(SLANG_RAM) $(ELAB_RAM) --top fgr_top; $(ELAB_CHECK)$(ELAB_MACROS)' \
	  > /dev/null && echo "elab $(BUILD_NAME) PASS" \
	  || { tail -30 $(OUT)/elab/yosys.log; echo "elab $(BUILD_NAME) FAIL"; exit 1; }

# FORMAL
# A proof passes only when sby says PASS within FORMAL_TIMEOUT seconds. The proofs
# run FORMAL_JOBS at a time, one solver each, longest first.
FORMAL_PROOFS  ?= fgr_ctl_seq/cover fgr_ctl_out/order fgr_ctl_seq/bound \
                  fgr_ctl_seq/bound_large fgr_ctl_seq/front fgr_ctl_seq/front_large
FORMAL_TIMEOUT := 420
FORMAL_JOBS    ?= 2
FORMAL_OUT     := $(ROOT)/build/formal

formal:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(FORMAL_OUT)/results.txt
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(subst /,.,$(FORMAL_PROOFS))) || true
	@for proof in $(FORMAL_PROOFS); do \
	  grep -q "^formal $$proof PASS" $(FORMAL_OUT)/results.txt 2>/dev/null || { \
	    echo "formal $$proof did not pass"; exit 1; }; \
	done

formal-%:
	@name=$(basename $*); task=$(subst .,,$(suffix $*)); proof=$$name/$$task; start=$$(date +%s); \
	  (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_OUT)/$${name}_$$task \
	    $$name.sby $$task > $(FORMAL_OUT)/$${name}_$$task.log 2>&1); status=$$?; \
	  time=$$(( $$(date +%s) - start ))s; \
	  if [ $$status -eq 0 ]; then echo "formal $$proof PASS $$time" | tee -a $(FORMAL_OUT)/results.txt; \
	  else echo "formal $$proof FAIL (rc=$$status) $$time" | tee -a $(FORMAL_OUT)/results.txt; exit 1; fi

clean:
	rm -rf build

# SYNTHESIS AND LAYOUT (outside CI)
include syn/flow.mk
