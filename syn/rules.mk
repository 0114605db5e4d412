# make synth: stock OpenROAD flow synthesis of one core and of the top level with the
# cores as boxes, then pre-placement timing at the slow corner with OpenSTA.
SYN_WORK ?= $(abspath $(BUILD))/syn
SYN_THREADS ?= 2
SYN_PATHS ?= 10
SYN_TOPS := ipk_core ipk_top
SYN_CONFIG := $(abspath syn/config.mk)
SYN_PLATFORM_LIB = $(FLOW_HOME)/platforms/ihp-sg13g2/lib
SYN_SRAM_LIB = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
SYN_SLOW_LIBS = $(SYN_PLATFORM_LIB)/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(SYN_SRAM_LIB)/RM_IHPSG13_1P_256x64_c2_bm_bist_slow_1p08V_125C.lib \
  $(SYN_SRAM_LIB)/RM_IHPSG13_1P_512x64_c2_bm_bist_slow_1p08V_125C.lib
syn_result = $(SYN_WORK)/$(1)/results/ihp-sg13g2/$(1)/base
syn_report = $(SYN_WORK)/$(1)/reports/ihp-sg13g2/$(1)/base

synth:
	@test -d "$(FLOW_HOME)" && test -d "$(PDK_ROOT)" || (echo "FLOW_HOME and PDK_ROOT must name the flow and the PDK"; false)
	@rm -rf $(SYN_WORK)
	@mkdir -p $(SYN_WORK)
	@for top in $(SYN_TOPS); do \
	  echo "synthesis of $$top"; \
	  $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) SYN_TOP=$$top \
	    WORK_HOME=$(SYN_WORK)/$$top NUM_CORES=$(SYN_THREADS) synth > $(SYN_WORK)/$$top.log 2>&1 \
	    || { tail -30 $(SYN_WORK)/$$top.log; exit 1; }; \
	  echo "timing of $$top"; \
	  STA_LIBS="$(SYN_SLOW_LIBS)" STA_TOP=$$top STA_PATHS=$(SYN_PATHS) \
	    STA_NETLIST=$(SYN_WORK)/$$top/results/ihp-sg13g2/$$top/base/1_2_yosys.v \
	    STA_SDC=$(abspath syn/constraint.sdc) \
	    sta -no_splash -exit syn/sta.tcl > $(SYN_WORK)/$$top.sta 2>&1 \
	    || { tail -30 $(SYN_WORK)/$$top.sta; exit 1; }; \
	done
	@python3 syn/report.py $(SYN_WORK) $(SYN_TOPS) > $(SYN_WORK)/report.txt \
	  || { cat $(SYN_WORK)/report.txt; exit 1; }
	@cat $(SYN_WORK)/report.txt
